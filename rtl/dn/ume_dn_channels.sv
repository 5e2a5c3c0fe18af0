// Downstream channels, steering and response merge

module ume_dn_channels
  import ume_pkg::*;
#(
    parameter  int unsigned SOURCES    = DN_SOURCES,
    parameter  int unsigned RD_IDS     = 64,
    parameter  int unsigned WR_IDS     = 32,
    parameter  int unsigned W_LINES    = 4,
    parameter  int unsigned IDLE_HOLD  = 8,
    localparam int unsigned IDLE_W     = $clog2(IDLE_HOLD + 1),
    localparam int unsigned TRK_SOURCE = int'(DN_SRC_TRACKER)
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_test_en,
    input cfg_t          i_cfg,
    input chan_setting_t i_chan,
    input logic          i_locked,

    // Tracker, one request port per channel
    input  logic    [CHANNELS-1:0] i_trk_req_valid,
    output logic    [CHANNELS-1:0] o_trk_req_ready,
    input  dn_req_t [CHANNELS-1:0] i_trk_req,

    // Other masters, steered by address (the tracker's slot is unused)
    input  logic    [SOURCES-1:0] i_req_valid,
    output logic    [SOURCES-1:0] o_req_ready,
    input  dn_req_t [SOURCES-1:0] i_req,

    // Merged answers, at most one per master and cycle
    output logic    [SOURCES-1:0] o_rsp_valid,
    output dn_rsp_t [SOURCES-1:0] o_rsp,

    // A second read beat for the tracker, to the other bank of a read entry
    output logic    o_trk_rd_valid,
    output dn_rsp_t o_trk_rd,

    // AXI4 master ports, one per channel
    output logic [CHANNELS-1:0]             o_m_awvalid,
    input  logic [CHANNELS-1:0]             i_m_awready,
    output logic [CHANNELS-1:0][M_ID_W-1:0] o_m_awid,
    output logic [CHANNELS-1:0][ADDR_W-1:0] o_m_awaddr,
    output logic [CHANNELS-1:0][       7:0] o_m_awlen,
    output logic [CHANNELS-1:0][       2:0] o_m_awsize,
    output logic [CHANNELS-1:0][       1:0] o_m_awburst,
    output logic [CHANNELS-1:0][       3:0] o_m_awcache,
    output logic [CHANNELS-1:0][       2:0] o_m_awprot,
    output logic [CHANNELS-1:0]             o_m_wvalid,
    input  logic [CHANNELS-1:0]             i_m_wready,
    output logic [CHANNELS-1:0][DATA_W-1:0] o_m_wdata,
    output logic [CHANNELS-1:0][STRB_W-1:0] o_m_wstrb,
    output logic [CHANNELS-1:0]             o_m_wlast,
    input  logic [CHANNELS-1:0]             i_m_bvalid,
    output logic [CHANNELS-1:0]             o_m_bready,
    input  logic [CHANNELS-1:0][M_ID_W-1:0] i_m_bid,
    input  logic [CHANNELS-1:0][       1:0] i_m_bresp,
    output logic [CHANNELS-1:0]             o_m_arvalid,
    input  logic [CHANNELS-1:0]             i_m_arready,
    output logic [CHANNELS-1:0][M_ID_W-1:0] o_m_arid,
    output logic [CHANNELS-1:0][ADDR_W-1:0] o_m_araddr,
    output logic [CHANNELS-1:0][       7:0] o_m_arlen,
    output logic [CHANNELS-1:0][       2:0] o_m_arsize,
    output logic [CHANNELS-1:0][       1:0] o_m_arburst,
    output logic [CHANNELS-1:0][       3:0] o_m_arcache,
    output logic [CHANNELS-1:0][       2:0] o_m_arprot,
    input  logic [CHANNELS-1:0]             i_m_rvalid,
    output logic [CHANNELS-1:0]             o_m_rready,
    input  logic [CHANNELS-1:0][M_ID_W-1:0] i_m_rid,
    input  logic [CHANNELS-1:0][DATA_W-1:0] i_m_rdata,
    input  logic [CHANNELS-1:0][       1:0] i_m_rresp,
    input  logic [CHANNELS-1:0]             i_m_rlast,

    // Clock gate of channel 1 and statistics events
    output logic                o_ch1_clk_en,
    output logic [CHANNELS-1:0] o_stat_rd_line,
    output logic [CHANNELS-1:0] o_stat_wr_line,
    output logic [         1:0] o_stat_meta_rd,
    output logic [         1:0] o_stat_meta_wr,
    output logic [         2:0] o_stat_dn_errors
);

  // Channel of every steered request
  logic [SOURCES-1:0] source_channel;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      source_channel[s] = line_channel(i_req[s].line_addr, i_chan);
    end
  end

  // Channel 1 wakes for a cycle before it takes a request
  // The arbiter's registered settings and window bounds load on its own
  // clock, so a request waits one cycle after a gated period.
  logic ch1_want;
  logic ch1_busy;
  logic ch1_awake_r;
  logic [IDLE_W-1:0] ch1_idle_r;

  always_comb begin
    ch1_want = i_trk_req_valid[1];
    for (int s = 0; s < SOURCES; s++) begin
      if (s != TRK_SOURCE) begin
        ch1_want |= i_req_valid[s] && source_channel[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch1_idle_r  <= '0;
      ch1_awake_r <= 1'b0;
    end else begin
      if (ch1_want || ch1_busy) begin
        ch1_idle_r <= '0;
      end else if (ch1_idle_r != IDLE_W'(IDLE_HOLD)) begin
        ch1_idle_r <= ch1_idle_r + 1'b1;
      end
      ch1_awake_r <= o_ch1_clk_en;
    end
  end

  assign o_ch1_clk_en = !i_rst_n ||
      (i_chan.two && (ch1_want || ch1_busy || (ch1_idle_r != IDLE_W'(IDLE_HOLD))));

  logic ch1_gclk;

  ume_clock_gate u_ch1_gate (
      .i_clk    (i_clk),
      .i_en     (o_ch1_clk_en),
      .i_test_en(i_test_en),
      .o_gclk   (ch1_gclk)
  );

  // Steer each request to the arbiter of its channel
  logic    [CHANNELS-1:0][SOURCES-1:0] arb_req_valid;
  logic    [CHANNELS-1:0][SOURCES-1:0] arb_req_ready;
  dn_req_t [CHANNELS-1:0][SOURCES-1:0] arb_req;
  logic    [CHANNELS-1:0][SOURCES-1:0] arb_rsp_valid;
  dn_rsp_t [CHANNELS-1:0][SOURCES-1:0] arb_rsp;
  logic    [CHANNELS-1:0][SOURCES-1:0] arb_rsp_hold;
  logic    [CHANNELS-1:0]              arb_busy;
  logic    [CHANNELS-1:0]              arb_stat_meta_rd;
  logic    [CHANNELS-1:0]              arb_stat_meta_wr;
  logic    [CHANNELS-1:0][        1:0] arb_stat_errors;
  logic    [CHANNELS-1:0]              channel_open;

  assign channel_open = {ch1_awake_r, 1'b1};

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (s == TRK_SOURCE) begin
          arb_req_valid[c][s] = i_trk_req_valid[c] && channel_open[c];
          arb_req[c][s] = i_trk_req[c];
        end else begin
          arb_req_valid[c][s] = i_req_valid[s] && (source_channel[s] == 1'(c)) && channel_open[c];
          arb_req[c][s] = i_req[s];
        end
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      o_req_ready[s] = (s != TRK_SOURCE) && arb_req_ready[source_channel[s]][s];
    end
    for (int c = 0; c < CHANNELS; c++) begin
      o_trk_req_ready[c] = arb_req_ready[c][TRK_SOURCE];
    end
  end

  // Only channel 1 has a clock gate to keep open
  logic unused_busy;

  assign ch1_busy = arb_busy[1];
  assign unused_busy = arb_busy[0];

  // One arbiter and port per channel
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    logic channel_clk;

    if (c == 0) begin : g_free_clock
      assign channel_clk = i_clk;
    end else begin : g_gated_clock
      assign channel_clk = ch1_gclk;
    end

    ume_dn_arbiter #(
        .SOURCES(SOURCES),
        .RD_IDS (RD_IDS),
        .WR_IDS (WR_IDS),
        .W_LINES(W_LINES)
    ) u_arbiter (
        .i_clk           (channel_clk),
        .i_rst_n         (i_rst_n),
        .i_cfg           (i_cfg),
        .i_locked        (i_locked),
        .i_req_valid     (arb_req_valid[c]),
        .o_req_ready     (arb_req_ready[c]),
        .i_req           (arb_req[c]),
        .o_rsp_valid     (arb_rsp_valid[c]),
        .o_rsp           (arb_rsp[c]),
        .i_rsp_hold      (arb_rsp_hold[c]),
        .o_m_awvalid     (o_m_awvalid[c]),
        .i_m_awready     (i_m_awready[c]),
        .o_m_awid        (o_m_awid[c]),
        .o_m_awaddr      (o_m_awaddr[c]),
        .o_m_awlen       (o_m_awlen[c]),
        .o_m_awsize      (o_m_awsize[c]),
        .o_m_awburst     (o_m_awburst[c]),
        .o_m_awcache     (o_m_awcache[c]),
        .o_m_awprot      (o_m_awprot[c]),
        .o_m_wvalid      (o_m_wvalid[c]),
        .i_m_wready      (i_m_wready[c]),
        .o_m_wdata       (o_m_wdata[c]),
        .o_m_wstrb       (o_m_wstrb[c]),
        .o_m_wlast       (o_m_wlast[c]),
        .i_m_bvalid      (i_m_bvalid[c]),
        .o_m_bready      (o_m_bready[c]),
        .i_m_bid         (i_m_bid[c]),
        .i_m_bresp       (i_m_bresp[c]),
        .o_m_arvalid     (o_m_arvalid[c]),
        .i_m_arready     (i_m_arready[c]),
        .o_m_arid        (o_m_arid[c]),
        .o_m_araddr      (o_m_araddr[c]),
        .o_m_arlen       (o_m_arlen[c]),
        .o_m_arsize      (o_m_arsize[c]),
        .o_m_arburst     (o_m_arburst[c]),
        .o_m_arcache     (o_m_arcache[c]),
        .o_m_arprot      (o_m_arprot[c]),
        .i_m_rvalid      (i_m_rvalid[c]),
        .o_m_rready      (o_m_rready[c]),
        .i_m_rid         (i_m_rid[c]),
        .i_m_rdata       (i_m_rdata[c]),
        .i_m_rresp       (i_m_rresp[c]),
        .i_m_rlast       (i_m_rlast[c]),
        .o_busy          (arb_busy[c]),
        .o_stat_rd_line  (o_stat_rd_line[c]),
        .o_stat_wr_line  (o_stat_wr_line[c]),
        .o_stat_meta_rd  (arb_stat_meta_rd[c]),
        .o_stat_meta_wr  (arb_stat_meta_wr[c]),
        .o_stat_dn_errors(arb_stat_errors[c])
    );
  end

  // Merge the answers
  // A beat taken from a port waits in its arbiter's capture register, with
  // RREADY low, while the other channel's beat goes to the same master. The
  // tracker takes both beats in one cycle when they are for read entries and
  // for different banks of its read line buffer. A write response or a
  // lock-drop answer waits for an R beat of the other channel, and two of
  // them, like two R beats, take turns per master.
  logic [SOURCES-1:0] read_offer0;
  logic [SOURCES-1:0] read_offer1;
  logic [SOURCES-1:0] pair;
  logic [SOURCES-1:0] read_collide;
  logic [SOURCES-1:0] write_collide;
  logic [SOURCES-1:0] read_turn_r;
  logic [SOURCES-1:0] write_turn_r;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      read_offer0[s] = arb_rsp_valid[0][s] && !arb_rsp[0][s].write;
      read_offer1[s] = arb_rsp_valid[1][s] && !arb_rsp[1][s].write;
      pair[s] = (s == TRK_SOURCE) && read_offer0[s] && read_offer1[s] &&
          !arb_rsp[0][s].tag[TRK_TAG_W-1] && !arb_rsp[1][s].tag[TRK_TAG_W-1] &&
          (arb_rsp[0][s].beat != arb_rsp[1][s].beat);
      read_collide[s] = read_offer0[s] && read_offer1[s] && !pair[s];
      write_collide[s] = arb_rsp_valid[0][s] && arb_rsp_valid[1][s] && !read_offer0[s] &&
          !read_offer1[s];
      arb_rsp_hold[0][s] = read_offer0[s] ? (read_collide[s] && read_turn_r[s]) :
          (arb_rsp_valid[0][s] && (read_offer1[s] || (write_collide[s] && write_turn_r[s])));
      arb_rsp_hold[1][s] = read_offer1[s] ? (read_collide[s] && !read_turn_r[s]) :
          (arb_rsp_valid[1][s] && (read_offer0[s] || (write_collide[s] && !write_turn_r[s])));
      o_rsp_valid[s] = arb_rsp_valid[0][s] || arb_rsp_valid[1][s];
      o_rsp[s] = (arb_rsp_valid[0][s] && !arb_rsp_hold[0][s]) ? arb_rsp[0][s] : arb_rsp[1][s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_turn_r  <= '0;
      write_turn_r <= '0;
    end else begin
      read_turn_r  <= read_turn_r ^ read_collide;
      write_turn_r <= write_turn_r ^ write_collide;
    end
  end

  // Channel 1's beat of a pair goes to the tracker's second read port
  assign o_trk_rd_valid = pair[TRK_SOURCE];
  assign o_trk_rd = arb_rsp[1][TRK_SOURCE];

  // Sum the events of both channels
  assign o_stat_meta_rd   = 2'(arb_stat_meta_rd[0]) + 2'(arb_stat_meta_rd[1]);
  assign o_stat_meta_wr   = 2'(arb_stat_meta_wr[0]) + 2'(arb_stat_meta_wr[1]);
  assign o_stat_dn_errors = 3'(arb_stat_errors[0]) + 3'(arb_stat_errors[1]);

  // Every request leaves on the channel of its address
  logic [CHANNELS-1:0] trk_channel;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      trk_channel[c] = line_channel(i_trk_req[c].line_addr, i_chan);
    end
  end

  a_tracker_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_trk_req_valid & (trk_channel ^ 2'b10)) == '0));
  a_tracker_slot_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req_valid[TRK_SOURCE]);
  a_one_channel_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_chan.two |-> !o_m_arvalid[1] && !o_m_awvalid[1] && !o_m_wvalid[1] && !o_ch1_clk_en);

  // At most one R beat a master, and one answer held on every collision
  a_tracker_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trk_rd_valid |-> !arb_rsp[0][TRK_SOURCE].tag[TRK_TAG_W-1] &&
      !arb_rsp[1][TRK_SOURCE].tag[TRK_TAG_W-1] &&
      (arb_rsp[0][TRK_SOURCE].beat != arb_rsp[1][TRK_SOURCE].beat));
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((arb_rsp_valid[0] & ~arb_rsp_hold[0]) & (arb_rsp_valid[1] & ~arb_rsp_hold[1]) &
      ~(SOURCES'(o_trk_rd_valid) << TRK_SOURCE)) == '0);
  a_hold_only_on_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((arb_rsp_hold[0] | arb_rsp_hold[1]) & ~(arb_rsp_valid[0] & arb_rsp_valid[1])) == '0);
  a_ready_one_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((arb_req_ready[0] & arb_req_ready[1] & ~(SOURCES'(1) << TRK_SOURCE)) == '0));

endmodule
