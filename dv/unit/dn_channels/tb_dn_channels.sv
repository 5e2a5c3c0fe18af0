// Downstream channels testbench

module tb_dn_channels;
  import ume_pkg::*;
  import tb_dn_channels_pkg::*;

  localparam int unsigned SOURCES = DN_SOURCES;
  localparam int unsigned TRACKER = int'(DN_SRC_TRACKER);
  localparam int unsigned PORTS = SOURCES + 1;
`ifdef DN_FULL_SIZE
  localparam int unsigned RD_IDS = 64;
  localparam int unsigned WR_IDS = 32;
  localparam int unsigned W_LINES = 4;
  localparam int unsigned CREDITS = 8;
`else
  localparam int unsigned RD_IDS = 16;
  localparam int unsigned WR_IDS = 8;
  localparam int unsigned W_LINES = 2;
  localparam int unsigned CREDITS = 4;
`endif
  localparam int unsigned IDLE_LIMIT = 16;
  localparam int unsigned MAX_OPEN = 48;
  localparam int unsigned MAX_ERRORS = 50;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle++;

  task automatic fail(input string text);
    errors++;
    $error("%0d: %s", cycle, text);
    if (errors > MAX_ERRORS) begin
      $display("TEST FAILED: stopped after %0d errors", errors);
      $finish;
    end
  endtask

  // Unit ports
  cfg_t cfg;
  chan_setting_t chan;
  logic locked = 1'b0;
  logic [CHANNELS-1:0] trk_req_valid;
  logic [CHANNELS-1:0] trk_req_ready;
  dn_req_t [CHANNELS-1:0] trk_req;
  logic [SOURCES-1:0] req_valid;
  logic [SOURCES-1:0] req_ready;
  dn_req_t [SOURCES-1:0] req;
  logic [SOURCES-1:0] rsp_valid;
  dn_rsp_t [SOURCES-1:0] rsp;
  logic trk_rd_valid;
  dn_rsp_t trk_rd;

  logic [CHANNELS-1:0] awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic [CHANNELS-1:0] arvalid, arready, rvalid, rready, rlast;
  logic [CHANNELS-1:0][M_ID_W-1:0] awid, bid, arid, rid;
  logic [CHANNELS-1:0][ADDR_W-1:0] awaddr, araddr;
  logic [CHANNELS-1:0][7:0] awlen, arlen;
  logic [CHANNELS-1:0][2:0] awsize, arsize, awprot, arprot;
  logic [CHANNELS-1:0][1:0] awburst, arburst, bresp, rresp;
  logic [CHANNELS-1:0][3:0] awcache, arcache;
  logic [CHANNELS-1:0][DATA_W-1:0] wdata, rdata;
  logic [CHANNELS-1:0][STRB_W-1:0] wstrb;
  logic ch1_clk_en;
  logic [CHANNELS-1:0] stat_rd_line, stat_wr_line;
  logic [1:0] stat_meta_rd, stat_meta_wr;
  logic [2:0] stat_dn_errors;

  ume_dn_channels #(
      .SOURCES(SOURCES),
      .RD_IDS (RD_IDS),
      .WR_IDS (WR_IDS),
      .W_LINES(W_LINES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_test_en       (1'b0),
      .i_cfg           (cfg),
      .i_chan          (chan),
      .i_locked        (locked),
      .i_trk_req_valid (trk_req_valid),
      .o_trk_req_ready (trk_req_ready),
      .i_trk_req       (trk_req),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (req),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .o_trk_rd_valid  (trk_rd_valid),
      .o_trk_rd        (trk_rd),
      .o_m_awvalid     (awvalid),
      .i_m_awready     (awready),
      .o_m_awid        (awid),
      .o_m_awaddr      (awaddr),
      .o_m_awlen       (awlen),
      .o_m_awsize      (awsize),
      .o_m_awburst     (awburst),
      .o_m_awcache     (awcache),
      .o_m_awprot      (awprot),
      .o_m_wvalid      (wvalid),
      .i_m_wready      (wready),
      .o_m_wdata       (wdata),
      .o_m_wstrb       (wstrb),
      .o_m_wlast       (wlast),
      .i_m_bvalid      (bvalid),
      .o_m_bready      (bready),
      .i_m_bid         (bid),
      .i_m_bresp       (bresp),
      .o_m_arvalid     (arvalid),
      .i_m_arready     (arready),
      .o_m_arid        (arid),
      .o_m_araddr      (araddr),
      .o_m_arlen       (arlen),
      .o_m_arsize      (arsize),
      .o_m_arburst     (arburst),
      .o_m_arcache     (arcache),
      .o_m_arprot      (arprot),
      .i_m_rvalid      (rvalid),
      .o_m_rready      (rready),
      .i_m_rid         (rid),
      .i_m_rdata       (rdata),
      .i_m_rresp       (rresp),
      .i_m_rlast       (rlast),
      .o_ch1_clk_en    (ch1_clk_en),
      .o_stat_rd_line  (stat_rd_line),
      .o_stat_wr_line  (stat_wr_line),
      .o_stat_meta_rd  (stat_meta_rd),
      .o_stat_meta_wr  (stat_meta_wr),
      .o_stat_dn_errors(stat_dn_errors)
  );

  // One memory controller model per port
  tb_dn_dram #(
      .CHANNEL(0)
  ) u_dram0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .setting(chan),
      .awvalid(awvalid[0]),
      .awready(awready[0]),
      .awid   (awid[0]),
      .awaddr (awaddr[0]),
      .awlen  (awlen[0]),
      .awsize (awsize[0]),
      .awburst(awburst[0]),
      .wvalid (wvalid[0]),
      .wready (wready[0]),
      .wdata  (wdata[0]),
      .wstrb  (wstrb[0]),
      .wlast  (wlast[0]),
      .bvalid (bvalid[0]),
      .bready (bready[0]),
      .bid    (bid[0]),
      .bresp  (bresp[0]),
      .arvalid(arvalid[0]),
      .arready(arready[0]),
      .arid   (arid[0]),
      .araddr (araddr[0]),
      .arlen  (arlen[0]),
      .arsize (arsize[0]),
      .arburst(arburst[0]),
      .rvalid (rvalid[0]),
      .rready (rready[0]),
      .rid    (rid[0]),
      .rdata  (rdata[0]),
      .rresp  (rresp[0]),
      .rlast  (rlast[0])
  );

  tb_dn_dram #(
      .CHANNEL(1)
  ) u_dram1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .setting(chan),
      .awvalid(awvalid[1]),
      .awready(awready[1]),
      .awid   (awid[1]),
      .awaddr (awaddr[1]),
      .awlen  (awlen[1]),
      .awsize (awsize[1]),
      .awburst(awburst[1]),
      .wvalid (wvalid[1]),
      .wready (wready[1]),
      .wdata  (wdata[1]),
      .wstrb  (wstrb[1]),
      .wlast  (wlast[1]),
      .bvalid (bvalid[1]),
      .bready (bready[1]),
      .bid    (bid[1]),
      .bresp  (bresp[1]),
      .arvalid(arvalid[1]),
      .arready(arready[1]),
      .arid   (arid[1]),
      .araddr (araddr[1]),
      .arlen  (arlen[1]),
      .arsize (arsize[1]),
      .arburst(arburst[1]),
      .rvalid (rvalid[1]),
      .rready (rready[1]),
      .rid    (rid[1]),
      .rdata  (rdata[1]),
      .rresp  (rresp[1]),
      .rlast  (rlast[1])
  );

  // Properties of the unit, with one watched answer at a time
  logic watch = 1'b0;

  always @(posedge clk) watch <= ($urandom_range(99) < 20);

  ume_dn_channels_props #(
      .SOURCES   (SOURCES),
      .RD_IDS    (RD_IDS),
      .WR_IDS    (WR_IDS),
      .IDLE_LIMIT(IDLE_LIMIT)
  ) u_props (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_chan         (chan),
      .i_locked       (locked),
      .i_watch        (watch),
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
      .arb_req_valid  (u_dut.arb_req_valid),
      .arb_req        (u_dut.arb_req),
      .arb_rsp_valid  (u_dut.arb_rsp_valid),
      .arb_rsp        (u_dut.arb_rsp),
      .arb_rsp_hold   (u_dut.arb_rsp_hold),
      .arb_busy       (u_dut.arb_busy)
  );

  // Request ports: the tracker's one per channel, then masters 1 and up
  logic [PORTS-1:0] port_valid = '0;
  dn_req_t port_req[PORTS];
  logic [PORTS-1:0] port_ready;

  function automatic int unsigned port_source(input int unsigned port);
    return (port < CHANNELS) ? TRACKER : port - 1;
  endfunction

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      trk_req_valid[c] = port_valid[c];
      trk_req[c] = port_req[c];
      port_ready[c] = trk_req_ready[c];
    end
    req_valid[TRACKER] = 1'b0;
    req[TRACKER] = '0;
    for (int s = 1; s < SOURCES; s++) begin
      req_valid[s] = port_valid[s+1];
      req[s] = port_req[s+1];
      port_ready[s+1] = req_ready[s];
    end
  end

  // Traffic settings, changed per burst
  int unsigned valid_pct = 60;
  logic [3:0] class_mask = 4'b1111;
  logic [1:0] chan_mask = 2'b11;
  int unsigned region_pct = 0;
  bit offer_in_reset = 1'b0;
  int unsigned budget[PORTS];
  int unsigned sent[PORTS];
  line_addr_t directed[PORTS][$];

  // Requests accepted and not yet answered, per master and tag
  typedef struct {
    bit read;
    bit dropped;
    bit down;
    bit b_seen;
    bit error;
    line_addr_t line;
    int unsigned channel;
    int unsigned beats;
    logic [1:0] b_resp;
    line_t data;
    logic [LINE_BYTES-1:0] strb;
  } pending_t;

  typedef logic [JOB_W:0] beat_key_t;
  typedef logic [JOB_W-1:0] tag_t;

  typedef struct {
    line_t data;
    logic [LINE_BYTES-1:0] strb;
  } w_line_t;

  pending_t pending[SOURCES][int];
  bit reserved[SOURCES][int];
  tag_t next_tag[SOURCES];
  int unsigned open_count[CHANNELS];
  beat_key_t r_order[SOURCES][CHANNELS][$];
  tag_t b_order[SOURCES][CHANNELS][$];
  line_addr_t rd_map[CHANNELS][int];
  line_addr_t wr_map[CHANNELS][int];
  line_addr_t aw_lines[CHANNELS][$];
  w_line_t w_lines[CHANNELS][$];
  logic [DATA_W-1:0] w_first[CHANNELS];
  logic [STRB_W-1:0] w_first_strb[CHANNELS];
  bit w_half[CHANNELS];

  // Counts, cleared at each cold reset
  int unsigned ar_count[CHANNELS];
  int unsigned aw_count[CHANNELS];
  int unsigned stat_rd_count[CHANNELS];
  int unsigned stat_wr_count[CHANNELS];
  int unsigned meta_rd_count = 0;
  int unsigned meta_wr_count = 0;
  int unsigned error_count = 0;
  int unsigned stat_meta_rd_sum = 0;
  int unsigned stat_meta_wr_sum = 0;
  int unsigned stat_error_sum = 0;

  // Counts over the whole run
  int unsigned accepted_total = 0;
  int unsigned answered_total = 0;
  int unsigned dropped_total = 0;
  int unsigned forgotten_total = 0;
  int unsigned collisions[SOURCES];
  int unsigned collisions_two = 0;
  int unsigned r_held = 0;
  int unsigned b_held = 0;
  int unsigned drop_held = 0;
  int unsigned write_collisions = 0;
  int unsigned pairs = 0;
  int unsigned bank_collisions = 0;
  int unsigned entry_collisions = 0;
  int unsigned lines_on[CHANNELS];
  int unsigned gated_cycles = 0;
  int unsigned wakes = 0;
  int unsigned gate_delay_max = 0;
  int unsigned idle_run = 0;
  bit en_prev = 1'b1;
  bit got[SOURCES][CHANNELS];

  // Last winner of read and of write collisions per master, -1 before the first
  int last_winner[2][SOURCES];

  // Build the next request of a port
  function automatic tag_t take_tag(input int unsigned s);
    tag_t tag;
    tag = next_tag[s];
    while (reserved[s].exists(int'(tag))) tag = JOB_W'(TAG_W'(tag + 1'b1));
    next_tag[s] = JOB_W'(TAG_W'(tag + 1'b1));
    reserved[s][int'(tag)] = 1'b1;
    return tag;
  endfunction

  function automatic dn_req_t make_request(input int unsigned p);
    dn_req_t request;
    int unsigned s;
    int unsigned want;
    int unsigned choice[$];
    line_addr_t line;
    s = port_source(p);
    for (int c = 0; c < 4; c++) if (class_mask[c]) choice.push_back(c);
    request.cls = dn_class_e'(choice[$urandom_range(choice.size()-1)]);
    request.tag = take_tag(s);

    // Pick a line, in the lock's regions when asked
    if (directed[p].size() != 0) begin
      line = directed[p].pop_front();
    end else begin
      line = {$urandom, $urandom};
      if ($urandom_range(99) < region_pct) begin
        line[REGION_LSB+:REGION_W] = ($urandom_range(3) == 0) ? REGION_W'(6) : REGION_W'(5);
      end
    end
    line[TAG_LSB+:TAG_W] = TAG_W'(request.tag);
    line[SOURCE_LSB+:SOURCE_W] = SOURCE_W'(s);

    // Move the line to the wanted channel by its granule bit
    if (p < CHANNELS) want = p;
    else if (chan_mask == 2'b01) want = 0;
    else if (chan_mask == 2'b10) want = 1;
    else want = 2;
    if (chan.two && want != 2 && line_channel_of(line, chan) != 1'(want)) begin
      line[1+chan.granule] = !line[1+chan.granule];
    end
    request.line_addr = line;
    for (int i = 0; i < LINE_BITS / 32; i++) request.data[32*i+:32] = $urandom;
    request.strb = {$urandom, $urandom};
    if (request.cls == DN_DATA_RD || request.cls == DN_META_RD) begin
      request.data = '0;
      request.strb = '0;
    end
    return request;
  endfunction

  function automatic bit port_open(input int unsigned p);
    if (p < CHANNELS) return chan_mask[p] && (chan.two || p == 0);
    return 1'b1;
  endfunction

  task automatic complete(input int unsigned s, input tag_t tag);
    open_count[pending[s][int'(tag)].channel]--;
    pending[s].delete(int'(tag));
    reserved[s].delete(int'(tag));
    answered_total++;
  endtask

  // Check one answer that a master takes, from its main port or, for the
  // tracker's pair, from the second read port
  task automatic take_answer(input int unsigned s, input dn_rsp_t answer, input int port_channel);
    pending_t entry;
    tag_t tag;
    tag = answer.tag;
    if (!pending[s].exists(int'(tag))) begin
      fail($sformatf("master %0d: answer for unknown tag %0d", s, tag));
      return;
    end
    entry = pending[s][int'(tag)];
    if (port_channel >= 0 && int'(entry.channel) != port_channel)
      fail($sformatf("master %0d: tag %0d of channel %0d on the port of channel %0d", s, tag,
                     entry.channel, port_channel));
    if (!u_dut.arb_rsp_valid[entry.channel][s])
      fail($sformatf("master %0d: answer of tag %0d while channel %0d has none", s, tag,
                     entry.channel));
    if (got[s][entry.channel])
      fail($sformatf("master %0d: two answers of channel %0d in one cycle", s, entry.channel));
    got[s][entry.channel] = 1'b1;

    if (entry.read) begin
      bit beat;
      beat = answer.beat;
      if (answer.write) fail($sformatf("master %0d: write answer to read tag %0d", s, tag));
      if (beat != 1'(entry.beats))
        fail($sformatf("master %0d: beat %0d of tag %0d out of order", s, beat, tag));
      if (!entry.down) fail($sformatf("master %0d: read tag %0d answered unsent", s, tag));
      if (answer.data != read_beat(entry.line, beat))
        fail($sformatf("master %0d: data of tag %0d, line %h", s, tag, entry.line));
      if (answer.resp != read_resp(entry.line, beat))
        fail($sformatf("master %0d: response of tag %0d, line %h", s, tag, entry.line));
      if (r_order[s][entry.channel].size() == 0 ||
          r_order[s][entry.channel][0] != {tag, beat}) begin
        fail($sformatf("master %0d: beat %0d of tag %0d out of port order", s, beat, tag));
      end else begin
        void'(r_order[s][entry.channel].pop_front());
      end
      if (answer.resp != RESP_OKAY) entry.error = 1'b1;
      entry.beats++;
      pending[s][int'(tag)] = entry;
      if (entry.beats == 2) begin
        if (entry.error) error_count++;
        complete(s, tag);
      end
    end else begin
      if (!answer.write) fail($sformatf("master %0d: read answer to write tag %0d", s, tag));
      if (port_channel == 1)
        fail($sformatf("master %0d: write tag %0d on the second read port", s, tag));
      if (entry.dropped) begin
        if (answer.resp != RESP_SLVERR)
          fail($sformatf("master %0d: dropped write tag %0d not refused", s, tag));
      end else begin
        if (!entry.b_seen) begin
          fail($sformatf("master %0d: write tag %0d answered before its B", s, tag));
        end else if (answer.resp != entry.b_resp) begin
          fail($sformatf("master %0d: write response of tag %0d", s, tag));
        end
        if (b_order[s][entry.channel].size() == 0 || b_order[s][entry.channel][0] != tag) begin
          fail($sformatf("master %0d: write tag %0d out of port order", s, tag));
        end else begin
          void'(b_order[s][entry.channel].pop_front());
        end
        if (answer.resp != RESP_OKAY) error_count++;
      end
      complete(s, tag);
    end
  endtask

  // Count the answer that a collision held, by kind
  function automatic void count_held(input int unsigned s, input int unsigned channel);
    dn_rsp_t held;
    held = u_dut.arb_rsp[channel][s];
    if (!held.write) r_held++;
    else if (pending[s].exists(int'(held.tag)) && pending[s][int'(held.tag)].dropped) drop_held++;
    else b_held++;
  endfunction

  // Check that a channel does not win two collisions of one kind in a row
  // The last winner is kept in one array that the reset also clears, and no
  // task argument carries it. Verilator made a temporary of the earlier
  // inout copy, so its value was lost between cycles.
  task automatic check_turn(input int unsigned s, input int unsigned winner, input bit write);
    string kind;
    kind = "read";
    if (write) kind = "write";
    if (last_winner[write][s] == int'(winner))
      fail($sformatf("master %0d: channel %0d won two %s collisions in a row", s, winner, kind));
    last_winner[write][s] = int'(winner);
  endtask

  // Monitor of every cycle: gate, ports, answers, then masters
  always @(posedge clk) begin
    bit ch1_active;
    bit r_wait[CHANNELS];

    // Channel 1 clock gate
    ch1_active = 1'b0;
    if (chan.two) begin
      for (int p = 0; p < PORTS; p++) begin
        if (port_valid[p] && line_channel_of(port_req[p].line_addr, chan)) ch1_active = 1'b1;
      end
      if (open_count[1] != 0) ch1_active = 1'b1;
    end
    if (!rst_n) begin
      if (!ch1_clk_en) fail("channel 1 clock gated in reset");
      idle_run = 0;
    end else if (!chan.two) begin
      if (ch1_clk_en) fail("channel 1 clock enabled in one-channel mode");
    end else begin
      if (ch1_active) begin
        if (!ch1_clk_en) fail("channel 1 clock gated while it has work");
        idle_run = 0;
      end else begin
        idle_run++;
        if (ch1_clk_en && idle_run >= IDLE_LIMIT)
          fail($sformatf("channel 1 clock enabled %0d cycles after its last work", idle_run));
      end
      if (!ch1_clk_en) begin
        gated_cycles++;
        if (en_prev && idle_run > gate_delay_max) gate_delay_max = idle_run;
      end else if (!en_prev) begin
        wakes++;
      end
    end
    en_prev = ch1_clk_en;

    // Nothing is taken in reset
    if (!rst_n) begin
      if (port_ready != '0) fail("request taken in reset");
      if (rready != '0 || bready != '0) fail("R or B ready in reset");
    end

    // Downstream ports
    for (int c = 0; c < CHANNELS; c++) begin
      if (!rst_n) continue;
      if (stat_rd_line[c]) stat_rd_count[c]++;
      if (stat_wr_line[c]) stat_wr_count[c]++;
      if (!chan.two && c == 1 && (arvalid[1] || awvalid[1] || wvalid[1]))
        fail("port 1 raised a valid in one-channel mode");
      if (!bready[c]) fail($sformatf("BREADY of port %0d low outside reset", c));

      if (arvalid[c] && arready[c]) begin
        line_addr_t line;
        int unsigned s;
        tag_t tag;
        line = araddr[c][ADDR_W-1:LINE_OFS_W];
        s = source_of(line);
        tag = tag_of(line);
        ar_count[c]++;
        lines_on[c]++;
        if (channel_of(araddr[c], chan) != 1'(c))
          fail($sformatf("read of %h left on port %0d", araddr[c], c));
        if (s >= SOURCES || !pending[s].exists(int'(tag)) || !pending[s][int'(tag)].read ||
            pending[s][int'(tag)].line != line || pending[s][int'(tag)].down) begin
          fail($sformatf("read of %h on port %0d matches no waiting request", araddr[c], c));
        end else begin
          pending[s][int'(tag)].down = 1'b1;
        end
        rd_map[c][int'(arid[c])] = line;
      end

      if (awvalid[c] && awready[c]) begin
        line_addr_t line;
        int unsigned s;
        tag_t tag;
        line = awaddr[c][ADDR_W-1:LINE_OFS_W];
        s = source_of(line);
        tag = tag_of(line);
        aw_count[c]++;
        lines_on[c]++;
        if (channel_of(awaddr[c], chan) != 1'(c))
          fail($sformatf("write of %h left on port %0d", awaddr[c], c));
        if (s >= SOURCES || !pending[s].exists(int'(tag)) || pending[s][int'(tag)].read ||
            pending[s][int'(tag)].line != line || pending[s][int'(tag)].down ||
            pending[s][int'(tag)].dropped) begin
          fail($sformatf("write of %h on port %0d matches no waiting request", awaddr[c], c));
        end else begin
          pending[s][int'(tag)].down = 1'b1;
        end
        wr_map[c][int'(awid[c])] = line;
        aw_lines[c].push_back(line);
      end

      // Write data follows the addresses in order
      if (wvalid[c] && wready[c]) begin
        if (!w_half[c]) begin
          w_first[c] = wdata[c];
          w_first_strb[c] = wstrb[c];
          w_half[c] = 1'b1;
        end else begin
          w_line_t beats;
          beats.data = {wdata[c], w_first[c]};
          beats.strb = {wstrb[c], w_first_strb[c]};
          w_lines[c].push_back(beats);
          w_half[c] = 1'b0;
        end
      end
      while (aw_lines[c].size() != 0 && w_lines[c].size() != 0) begin
        line_addr_t line;
        w_line_t beats;
        int unsigned s;
        line  = aw_lines[c].pop_front();
        beats = w_lines[c].pop_front();
        s = source_of(line);
        if (s < SOURCES && pending[s].exists(int'(tag_of(line)))) begin
          if (beats.data != pending[s][int'(tag_of(line))].data ||
              beats.strb != pending[s][int'(tag_of(line))].strb)
            fail($sformatf("write data of line %h on port %0d", line, c));
        end
      end

      if (rvalid[c] && rready[c]) begin
        if (!rd_map[c].exists(int'(rid[c]))) begin
          fail($sformatf("read beat with unknown ID %0d on port %0d", rid[c], c));
        end else begin
          line_addr_t line;
          int unsigned s;
          tag_t tag;
          line = rd_map[c][int'(rid[c])];
          s = source_of(line);
          tag = tag_of(line);
          if (rdata[c] != read_beat(line, rlast[c])) fail("memory model beat");
          if (s < SOURCES) r_order[s][c].push_back({tag, rlast[c]});
          if (rlast[c]) rd_map[c].delete(int'(rid[c]));
        end
      end

      if (bvalid[c] && bready[c]) begin
        if (!wr_map[c].exists(int'(bid[c]))) begin
          fail($sformatf("write response with unknown ID %0d on port %0d", bid[c], c));
        end else begin
          line_addr_t line;
          int unsigned s;
          tag_t tag;
          line = wr_map[c][int'(bid[c])];
          s = source_of(line);
          tag = tag_of(line);
          if (s < SOURCES && pending[s].exists(int'(tag))) begin
            pending[s][int'(tag)].b_seen = 1'b1;
            pending[s][int'(tag)].b_resp = bresp[c];
            b_order[s][c].push_back(tag);
          end
          wr_map[c].delete(int'(bid[c]));
        end
      end
    end

    // Answers to the masters
    for (int c = 0; c < CHANNELS; c++) r_wait[c] = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      bit offer[CHANNELS];
      bit read[CHANNELS];
      bit pair;
      for (int c = 0; c < CHANNELS; c++) begin
        offer[c] = u_dut.arb_rsp_valid[c][s];
        read[c] = offer[c] && !u_dut.arb_rsp[c][s].write;
        got[s][c] = 1'b0;
      end
      if (!rst_n) continue;

      // The tracker takes two read beats together for read entries and
      // different beats, and otherwise one answer a cycle
      pair = (s == TRACKER) && read[0] && read[1] &&
          !u_dut.arb_rsp[0][s].tag[TRK_TAG_W-1] && !u_dut.arb_rsp[1][s].tag[TRK_TAG_W-1] &&
          (u_dut.arb_rsp[0][s].beat != u_dut.arb_rsp[1][s].beat);
      if (s == TRACKER && trk_rd_valid != pair)
        fail($sformatf("second read port valid %0d where the pair rule gives %0d", trk_rd_valid,
                       pair));
      if (rsp_valid[s]) take_answer(s, rsp[s], pair ? 0 : -1);
      if (s == TRACKER && trk_rd_valid) take_answer(s, trk_rd, 1);

      // Collisions: read beats go before write answers, and the channels
      // take turns between two read beats and between two write answers
      if (offer[0] && offer[1]) begin
        if (!chan.two) fail($sformatf("master %0d: collision in one-channel mode", s));
        if (pair) begin
          pairs++;
          if (!got[s][0] || !got[s][1]) fail("tracker pair not taken together");
        end else if (got[s][0] == got[s][1]) begin
          fail($sformatf("master %0d: collision gave %0d answers", s, got[s][0] + got[s][1]));
        end else begin
          int unsigned winner;
          winner = got[s][1] ? 1 : 0;
          collisions[s]++;
          count_held(s, 1 - winner);
          if (read[0] && read[1]) begin
            check_turn(s, winner, 1'b0);
            if (s == TRACKER) begin
              if (u_dut.arb_rsp[0][s].tag[TRK_TAG_W-1] || u_dut.arb_rsp[1][s].tag[TRK_TAG_W-1])
                entry_collisions++;
              else bank_collisions++;
            end
          end else if (read[0] || read[1]) begin
            if (!read[winner])
              fail($sformatf("master %0d: write answer of channel %0d went before a read beat", s,
                             winner));
          end else begin
            write_collisions++;
            check_turn(s, winner, 1'b1);
          end
        end
      end

      // Nothing waits without a collision, and a waiting read beat keeps RREADY low
      for (int c = 0; c < CHANNELS; c++) begin
        if (offer[c] && !got[s][c] && !(offer[1-c] && got[s][1-c]))
          fail($sformatf("master %0d: answer of channel %0d held without a collision", s, c));
        if (read[c] && !got[s][c]) r_wait[c] = 1'b1;
      end
    end

    // RREADY is low exactly while a read beat waits
    for (int c = 0; c < CHANNELS; c++) begin
      if (rst_n && rready[c] == r_wait[c])
        fail($sformatf("RREADY of port %0d is %0d with a held beat %0d", c, rready[c], r_wait[c]));
    end

    // Statistics of both ports
    if (rst_n) begin
      stat_meta_rd_sum += stat_meta_rd;
      stat_meta_wr_sum += stat_meta_wr;
      stat_error_sum += stat_dn_errors;
    end

    // Masters offer requests and hold them until taken
    for (int p = 0; p < PORTS; p++) begin
      int unsigned s;
      bit free;
      s = port_source(p);
      free = !port_valid[p];
      if (rst_n && port_valid[p] && port_ready[p]) begin
        pending_t entry;
        entry.read = (port_req[p].cls == DN_DATA_RD || port_req[p].cls == DN_META_RD);
        entry.dropped = !entry.read && locked && guarded(port_req[p].line_addr, cfg);
        entry.down = 1'b0;
        entry.b_seen = 1'b0;
        entry.error = 1'b0;
        entry.line = port_req[p].line_addr;
        entry.channel = line_channel_of(port_req[p].line_addr, chan);
        entry.beats = 0;
        entry.b_resp = '0;
        entry.data = port_req[p].data;
        entry.strb = port_req[p].strb;
        if (p < CHANNELS && entry.channel != p)
          fail($sformatf("tracker port %0d carried line %h", p, entry.line));
        if (pending[s].exists(int'(port_req[p].tag)))
          fail($sformatf("master %0d: tag %0d taken twice", s, port_req[p].tag));
        pending[s][int'(port_req[p].tag)] = entry;
        open_count[entry.channel]++;
        accepted_total++;
        if (entry.dropped) dropped_total++;
        if (port_req[p].cls == DN_META_RD) meta_rd_count++;
        if (port_req[p].cls == DN_META_WR && !entry.dropped) meta_wr_count++;
        sent[p]++;
        free = 1'b1;
      end
      if (!rst_n && !offer_in_reset) begin
        if (port_valid[p]) reserved[s].delete(int'(port_req[p].tag));
        port_valid[p] <= 1'b0;
      end else if (free) begin
        if (sent[p] < budget[p] && reserved[s].size() < MAX_OPEN && port_open(p) &&
            $urandom_range(99) < valid_pct) begin
          port_valid[p] <= 1'b1;
          port_req[p] <= make_request(p);
        end else begin
          port_valid[p] <= 1'b0;
        end
      end
    end
  end

  // Forget everything in flight, keeping requests still offered
  task automatic clear_models();
    for (int s = 0; s < SOURCES; s++) begin
      forgotten_total += pending[s].size();
      pending[s].delete();
      reserved[s].delete();
      last_winner[0][s] = -1;
      last_winner[1][s] = -1;
      for (int c = 0; c < CHANNELS; c++) begin
        r_order[s][c].delete();
        b_order[s][c].delete();
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (port_valid[p]) reserved[port_source(p)][int'(port_req[p].tag)] = 1'b1;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      open_count[c] = 0;
      rd_map[c].delete();
      wr_map[c].delete();
      aw_lines[c].delete();
      w_lines[c].delete();
      w_half[c] = 1'b0;
      ar_count[c] = 0;
      aw_count[c] = 0;
      stat_rd_count[c] = 0;
      stat_wr_count[c] = 0;
    end
    meta_rd_count = 0;
    meta_wr_count = 0;
    error_count = 0;
    stat_meta_rd_sum = 0;
    stat_meta_wr_sum = 0;
    stat_error_sum = 0;
  endtask

  // Cold reset with new settings, which the straps would give
  task automatic cold_reset(input bit two, input int unsigned granule, input int cycles);
    @(posedge clk);
    #0.1 rst_n = 1'b0;
    chan.two = two;
    chan.granule = 2'(granule);
    locked = 1'b0;
    repeat (cycles) @(posedge clk);
    clear_models();
    #0.1 rst_n = 1'b1;
    $display("tb_dn_channels: cold reset into %s at granule %0d B", two ? "two channels" :
             "one channel", 128 << granule);
  endtask

  function automatic bit all_done();
    for (int p = 0; p < PORTS; p++) begin
      if (port_open(p) && sent[p] < budget[p]) return 1'b0;
    end
    for (int s = 0; s < SOURCES; s++) if (pending[s].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic set_budget(input int unsigned count);
    for (int p = 0; p < PORTS; p++) begin
      sent[p] = 0;
      budget[p] = count;
    end
  endtask

  task automatic run_until_done(input string phase, input int limit);
    int waited = 0;
    while (!all_done() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_done()) fail($sformatf("%s: traffic did not finish", phase));
    set_budget(0);
  endtask

  // Idle ports, empty models and statistics that match the ports
  task automatic check_idle(input string phase);
    repeat (IDLE_LIMIT + 4) @(posedge clk);
    if (ch1_clk_en) fail($sformatf("%s: channel 1 clock enabled when idle", phase));
    if (u_dram0.in_flight() != 0 || u_dram1.in_flight() != 0)
      fail($sformatf("%s: memory transactions left", phase));
    for (int c = 0; c < CHANNELS; c++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (r_order[s][c].size() != 0 || b_order[s][c].size() != 0)
          fail($sformatf("%s: master %0d lost answers of port %0d", phase, s, c));
      end
      if (aw_lines[c].size() != 0 || w_lines[c].size() != 0 || w_half[c])
        fail($sformatf("%s: write data of port %0d unmatched", phase, c));
      if (stat_rd_count[c] != ar_count[c] || stat_wr_count[c] != aw_count[c])
        fail($sformatf("%s: port %0d statistics give %0d reads and %0d writes, the port %0d and %0d",
                       phase, c, stat_rd_count[c], stat_wr_count[c], ar_count[c], aw_count[c]));
    end
    if (stat_meta_rd_sum != meta_rd_count || stat_meta_wr_sum != meta_wr_count)
      fail($sformatf("%s: metadata statistics give %0d reads and %0d writes, expected %0d and %0d",
                     phase, stat_meta_rd_sum, stat_meta_wr_sum, meta_rd_count, meta_wr_count));
    if (stat_error_sum != error_count)
      fail($sformatf("%s: %0d downstream errors counted, expected %0d", phase, stat_error_sum,
                     error_count));
  endtask

  // Bursts of traffic with idle gaps, each burst on both channels or on one
  task automatic run_bursts(input string phase, input int bursts);
    for (int b = 0; b < bursts; b++) begin
      case ($urandom_range(3))
        0: chan_mask = 2'b01;
        1: chan_mask = chan.two ? 2'b10 : 2'b11;
        default: chan_mask = 2'b11;
      endcase
      valid_pct = $urandom_range(100, 30);
      u_dram0.randomize_timing();
      u_dram1.randomize_timing();
      set_budget($urandom_range(40, 5));
      run_until_done(phase, 200000);
      repeat ($urandom_range(40)) @(posedge clk);
    end
    chan_mask = 2'b11;
    check_idle(phase);
    $display("tb_dn_channels: %s done at cycle %0d, %0d collisions so far", phase, cycle,
             collisions_sum());
  endtask

  // Tracker reads on both channels from fast memories, so that their beats meet
  task automatic run_tracker_reads(input string phase, input int bursts);
    class_mask = 4'b0101;
    for (int b = 0; b < bursts; b++) begin
      valid_pct = $urandom_range(100, 70);
      u_dram0.randomize_timing();
      u_dram1.randomize_timing();
      u_dram0.lat_max = u_dram0.lat_min + $urandom_range(8);
      u_dram1.lat_max = u_dram1.lat_min + $urandom_range(8);
      u_dram0.r_pct = 100;
      u_dram1.r_pct = 100;
      set_budget(0);
      for (int c = 0; c < CHANNELS; c++) budget[c] = $urandom_range(60, 20);
      run_until_done(phase, 200000);
      repeat ($urandom_range(20)) @(posedge clk);
    end
    class_mask = 4'b1111;
    check_idle(phase);
    $display("tb_dn_channels: %s done at cycle %0d, %0d tracker pairs so far", phase, cycle, pairs);
  endtask

  function automatic int unsigned collisions_sum();
    int unsigned total = 0;
    for (int s = 0; s < SOURCES; s++) total += collisions[s];
    return total;
  endfunction

  // Worked examples of the channel function, at 128, 256 and 512 B
  localparam int unsigned EXAMPLES = 10;
  localparam logic [ADDR_W-1:0] EXAMPLE_ADDR[EXAMPLES] = '{
      40'h0,
      40'h80,
      40'h100,
      40'h180,
      40'h200,
      40'h8000,
      40'h8080,
      40'h1_0000,
      40'h100_0080,
      40'h80_0000_0100
  };
  localparam logic [2:0] EXAMPLE_CHANNEL[EXAMPLES] = '{
      3'b000,
      3'b001,
      3'b010,
      3'b011,
      3'b100,
      3'b001,
      3'b000,
      3'b010,
      3'b011,
      3'b010
  };

  task automatic check_examples();
    for (int e = 0; e < EXAMPLES; e++) begin
      for (int g = 0; g < 3; g++) begin
        chan_setting_t setting;
        setting.two = 1'b1;
        setting.granule = 2'(g);
        if (channel_of(EXAMPLE_ADDR[e], setting) != EXAMPLE_CHANNEL[e][g])
          fail($sformatf("channel of %h at granule %0d", EXAMPLE_ADDR[e], g));
        setting.two = 1'b0;
        if (channel_of(EXAMPLE_ADDR[e], setting) != 1'b0)
          fail($sformatf("channel of %h in one-channel mode", EXAMPLE_ADDR[e]));
      end
    end
  endtask

  // Send the worked examples from every other master
  task automatic queue_examples();
    for (int p = CHANNELS; p < PORTS; p++) begin
      for (int e = 0; e < EXAMPLES; e++) directed[p].push_back(EXAMPLE_ADDR[e][ADDR_W-1:LINE_OFS_W]);
    end
  endtask

  initial begin
    cfg = '0;
    cfg.arb_data_weight = 4'd2;
    cfg.arb_meta_weight = 4'd1;
    cfg.arb_meta_credits = 5'(CREDITS);
    chan = '0;
    for (int s = 0; s < SOURCES; s++) begin
      next_tag[s] = '0;
      collisions[s] = 0;
      last_winner[0][s] = -1;
      last_winner[1][s] = -1;
    end
    for (int c = 0; c < CHANNELS; c++) lines_on[c] = 0;
    set_budget(0);
    check_examples();

    // Every granule, with the worked examples first
    for (int g = 0; g < 3; g++) begin
      cold_reset(1'b1, g, 4);
      queue_examples();
      chan_mask = 2'b11;
      set_budget(EXAMPLES);
      run_until_done("worked examples", 20000);
      run_bursts($sformatf("bursts at %0d B", 128 << g), 12);
    end

    // Tracker beat pairs, and the same-beat and write-entry beats that take turns
    $display("tb_dn_channels: tracker reads on both channels");
    cold_reset(1'b1, $urandom_range(2), 3);
    run_tracker_reads("tracker reads", 6);

    // Lock, with writes into the window and the metadata region refused
    $display("tb_dn_channels: lock");
    cold_reset(1'b1, $urandom_range(2), 3);
    cfg.win_base = PAGE_ADDR_W'(5) << (PAGE_ADDR_W - REGION_W);
    cfg.win_pages = 23'h7F_FFFF;
    cfg.meta_base = PAGE_ADDR_W'(6) << (PAGE_ADDR_W - REGION_W);
    region_pct = 60;
    valid_pct = 80;
    set_budget(150);
    repeat (40) @(posedge clk);
    @(negedge clk);
    locked = 1'b1;
    run_until_done("lock", 200000);
    check_idle("lock");
    $display("tb_dn_channels: %0d writes refused under the lock so far", dropped_total);
    region_pct = 0;
    cfg.win_pages = '0;

    // Cold reset in mid-traffic, with requests offered through it
    $display("tb_dn_channels: cold reset under traffic");
    cold_reset(1'b1, $urandom_range(2), 3);
    valid_pct = 80;
    set_budget(200);
    repeat ($urandom_range(300, 100)) @(posedge clk);
    offer_in_reset = 1'b1;
    cold_reset(1'b1, chan.granule, 3);
    set_budget(60);
    run_until_done("after a reset under traffic", 200000);
    offer_in_reset = 1'b0;
    check_idle("after a reset under traffic");

    // Cold reset while channel 1 is gated, then channel 1 at once
    $display("tb_dn_channels: cold reset while channel 1 is gated");
    repeat (40) @(posedge clk);
    if (ch1_clk_en) fail("channel 1 not gated before the reset");
    offer_in_reset = 1'b1;
    chan_mask = 2'b10;
    valid_pct = 100;
    set_budget(20);
    cold_reset(1'b1, chan.granule, 1);
    run_until_done("channel 1 after a gated reset", 200000);
    offer_in_reset = 1'b0;
    chan_mask = 2'b11;
    check_idle("channel 1 after a gated reset");

    // One-channel mode, then back to two channels
    collisions_two = collisions_sum();
    cold_reset(1'b0, $urandom_range(2), 4);
    queue_examples();
    set_budget(EXAMPLES);
    run_until_done("worked examples in one-channel mode", 20000);
    run_bursts("one channel", 8);
    if (collisions_sum() != collisions_two) fail("collisions in one-channel mode");
    cold_reset(1'b1, $urandom_range(2), 4);
    run_bursts("two channels again", 4);

    // Summary
    $display("tb_dn_channels: %0d requests taken, %0d answered, %0d cut off by a reset, %0d %s",
             accepted_total, answered_total, forgotten_total, dropped_total, "refused by the lock");
    $display("tb_dn_channels: %0d lines on port 0, %0d on port 1", lines_on[0], lines_on[1]);
    for (int s = 0; s < SOURCES; s++) begin
      $display("tb_dn_channels: master %0d had %0d collisions", s, collisions[s]);
    end
    $display("tb_dn_channels: held on collisions: %0d read beats, %0d write responses, %0d refusals",
             r_held, b_held, drop_held);
    $display("tb_dn_channels: %0d collisions of two write answers", write_collisions);
    $display("tb_dn_channels: tracker: %0d beat pairs taken together, %0d same-beat and %0d %s",
             pairs, bank_collisions, entry_collisions, "write-entry collisions taking turns");
    $display("tb_dn_channels: channel 1 gated %0d cycles, woke %0d times, gated at most %0d cycles after its last work",
             gated_cycles, wakes, gate_delay_max);
    $display("tb_dn_channels: watched %0d read beats, %0d write responses and %0d refusals reach their masters, the slowest after %0d, %0d and %0d cycles",
             u_props.watched[0], u_props.watched[1], u_props.watched[2],
             u_props.watch_wait_max[0] + 1, u_props.watch_wait_max[1] + 1,
             u_props.watch_wait_max[2] + 1);
    $display("tb_dn_channels: %0d requests watched from their master to their last answer",
             u_props.requests_watched);
    $display("tb_dn_channels: %0d cycles", cycle);
    if (collisions_sum() == 0 || r_held == 0 || b_held == 0 || drop_held == 0)
      fail("a kind of collision never happened");
    if (collisions[TRACKER] == 0) fail("the tracker never saw a collision");
    if (write_collisions == 0) fail("two write answers never met");
    if (pairs == 0 || bank_collisions == 0 || entry_collisions == 0)
      fail("a kind of tracker beat collision never happened");
    if (accepted_total != answered_total + forgotten_total)
      fail($sformatf("%0d requests taken, %0d answered and %0d cut off by a reset", accepted_total,
                     answered_total, forgotten_total));
    if (gated_cycles == 0 || wakes == 0) fail("channel 1 was never gated and woken");
    if (dropped_total == 0) fail("no write was refused under the lock");
    if (u_props.watched[0] == 0 || u_props.watched[1] == 0 || u_props.watched[2] == 0)
      fail("a kind of answer was never watched");
    if (u_props.requests_watched == 0) fail("no request was watched to its last answer");
    errors += u_dram0.errors + u_dram1.errors + u_props.failures;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #8000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
