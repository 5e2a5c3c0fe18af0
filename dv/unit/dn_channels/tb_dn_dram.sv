// Memory controller model of one downstream channel

module tb_dn_dram
  import ume_pkg::*;
  import tb_dn_channels_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,
    input chan_setting_t setting,

    input  logic              awvalid,
    output logic              awready,
    input  logic [M_ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              wvalid,
    output logic              wready,
    input  logic [DATA_W-1:0] wdata,
    input  logic [STRB_W-1:0] wstrb,
    input  logic              wlast,
    output logic              bvalid,
    input  logic              bready,
    output logic [M_ID_W-1:0] bid,
    output logic [       1:0] bresp,
    input  logic              arvalid,
    output logic              arready,
    input  logic [M_ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    output logic              rvalid,
    input  logic              rready,
    output logic [M_ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast
);

  // Settings, changed by the testbench per phase
  int unsigned lat_min = 1;
  int unsigned lat_max = 40;
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned r_pct = 80;
  int unsigned b_pct = 80;
  int unsigned b_error_pct = 5;

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle++;

  task automatic fail(input string text);
    errors++;
    $error("%0d: dram%0d: %s", cycle, CHANNEL, text);
  endtask

  // Pick new random settings
  task automatic randomize_timing();
    lat_min = $urandom_range(20, 1);
    lat_max = lat_min + $urandom_range(60);
    ar_ready_pct = $urandom_range(100, 30);
    aw_ready_pct = $urandom_range(100, 30);
    w_ready_pct = $urandom_range(100, 30);
    r_pct = $urandom_range(100, 40);
    b_pct = $urandom_range(100, 40);
  endtask

  typedef struct {
    logic [M_ID_W-1:0] id;
    line_addr_t line;
    int beat;
    longint due;
  } rd_job_t;

  typedef struct {
    logic [M_ID_W-1:0] id;
    logic [1:0] resp;
    longint due;
  } b_job_t;

  rd_job_t rd_jobs[$];
  b_job_t b_jobs[$];
  logic [M_ID_W-1:0] aw_ids[$];
  int w_beats = 0;
  bit rd_busy[int];
  bit wr_busy[int];

  function automatic int in_flight();
    return rd_busy.size() + wr_busy.size();
  endfunction

  // Last cycle's address and data channels, to check that they hold
  logic ar_wait_r = 1'b0;
  logic aw_wait_r = 1'b0;
  logic w_wait_r = 1'b0;
  logic [M_ID_W+ADDR_W-1:0] ar_last_r;
  logic [M_ID_W+ADDR_W-1:0] aw_last_r;
  logic [DATA_W+STRB_W:0] w_last_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      ar_wait_r <= 1'b0;
      aw_wait_r <= 1'b0;
      w_wait_r <= 1'b0;
      rd_jobs.delete();
      b_jobs.delete();
      aw_ids.delete();
      w_beats = 0;
      rd_busy.delete();
      wr_busy.delete();
    end else begin
      // Requests hold until taken
      if (ar_wait_r && (!arvalid || {arid, araddr} != ar_last_r)) fail("AR changed before ready");
      if (aw_wait_r && (!awvalid || {awid, awaddr} != aw_last_r)) fail("AW changed before ready");
      if (w_wait_r && (!wvalid || {wdata, wstrb, wlast} != w_last_r)) fail("W changed before ready");
      ar_wait_r <= arvalid && !arready;
      aw_wait_r <= awvalid && !awready;
      w_wait_r  <= wvalid && !wready;
      ar_last_r <= {arid, araddr};
      aw_last_r <= {awid, awaddr};
      w_last_r  <= {wdata, wstrb, wlast};

      // Every address belongs to this channel
      if (arvalid && channel_of(araddr, setting) != 1'(CHANNEL))
        fail($sformatf("read of %h belongs to the other channel", araddr));
      if (awvalid && channel_of(awaddr, setting) != 1'(CHANNEL))
        fail($sformatf("write of %h belongs to the other channel", awaddr));

      // Take addresses and data
      if (arvalid && arready) begin
        rd_job_t job;
        if (rd_busy.exists(arid)) fail($sformatf("read ID %0d reused in flight", arid));
        rd_busy[arid] = 1'b1;
        if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01 || araddr[5:0] != 0)
          fail("read burst shape");
        job.id   = arid;
        job.line = araddr[ADDR_W-1:LINE_OFS_W];
        job.beat = 0;
        job.due  = cycle + $urandom_range(lat_max, lat_min);
        rd_jobs.push_back(job);
      end
      if (awvalid && awready) begin
        if (wr_busy.exists(awid)) fail($sformatf("write ID %0d reused in flight", awid));
        wr_busy[awid] = 1'b1;
        if (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01 || awaddr[5:0] != 0)
          fail("write burst shape");
        aw_ids.push_back(awid);
      end
      if (wvalid && wready) begin
        if (wlast != (w_beats % 2 == 1)) fail("WLAST on the wrong beat");
        w_beats++;
      end

      // Answer a write once its address and both beats are in
      if (aw_ids.size() > 0 && w_beats >= 2) begin
        b_job_t job;
        job.id = aw_ids.pop_front();
        job.resp = ($urandom_range(99) < b_error_pct) ? RESP_SLVERR : RESP_OKAY;
        job.due = cycle + $urandom_range(lat_max, lat_min);
        b_jobs.push_back(job);
        w_beats -= 2;
      end

      // Send beats of any due read, so IDs finish out of order, and keep a
      // beat on the port until it is taken
      if (rvalid && rready && rlast) rd_busy.delete(rid);
      if (!rvalid || rready) begin
        automatic int ready_jobs[$];
        rvalid <= 1'b0;
        foreach (rd_jobs[i]) if (rd_jobs[i].due <= cycle) ready_jobs.push_back(i);
        if (ready_jobs.size() > 0 && $urandom_range(99) < r_pct) begin
          automatic int pick;
          pick = ready_jobs[$urandom_range(ready_jobs.size()-1)];
          rvalid <= 1'b1;
          rid <= rd_jobs[pick].id;
          rdata <= read_beat(rd_jobs[pick].line, 1'(rd_jobs[pick].beat));
          rresp <= read_resp(rd_jobs[pick].line, 1'(rd_jobs[pick].beat));
          rlast <= (rd_jobs[pick].beat == 1);
          if (rd_jobs[pick].beat == 1) rd_jobs.delete(pick);
          else rd_jobs[pick].beat = 1;
        end
      end

      // Send write responses in any order
      if (bvalid && bready) wr_busy.delete(bid);
      if (!bvalid || bready) begin
        automatic int ready_jobs[$];
        bvalid <= 1'b0;
        foreach (b_jobs[i]) if (b_jobs[i].due <= cycle) ready_jobs.push_back(i);
        if (ready_jobs.size() > 0 && $urandom_range(99) < b_pct) begin
          automatic int pick;
          pick = ready_jobs[$urandom_range(ready_jobs.size()-1)];
          bvalid <= 1'b1;
          bid <= b_jobs[pick].id;
          bresp <= b_jobs[pick].resp;
          b_jobs.delete(pick);
        end
      end

      arready <= ($urandom_range(99) < ar_ready_pct);
      awready <= ($urandom_range(99) < aw_ready_pct);
      wready  <= ($urandom_range(99) < w_ready_pct);
    end
  end

endmodule
