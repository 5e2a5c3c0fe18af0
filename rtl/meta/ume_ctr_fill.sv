// Counter cache MSHRs and fills

module ume_ctr_fill
  import ume_pkg::*;
#(
    parameter int unsigned MSHRS = CTR_MSHRS,
    parameter int unsigned WAYS = CTR_WAYS,
    parameter int unsigned WB_ENTRIES = 4,
    parameter int unsigned RETRIES = DN_RETRIES,
    localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [PAGE_ADDR_W-1:0] i_meta_base,

    // Allocation by the lookup stage, and fills that retry downstream errors
    input  logic                  i_alloc,
    input  ctr_idx_t              i_alloc_line,
    input  logic                  i_alloc_retry,
    output logic                  o_free_any,
    output logic     [MSHR_W-1:0] o_free_idx,
    input  logic                  i_merge_retry,
    input  logic     [MSHR_W-1:0] i_merge_idx,

    // MSHR view
    output logic     [MSHRS-1:0]            o_valid,
    output ctr_idx_t [MSHRS-1:0]            o_line,
    output logic     [MSHRS-1:0][WAY_W-1:0] o_way,
    output logic     [MSHRS-1:0]            o_replay,
    output logic     [MSHRS-1:0]            o_error,
    output logic     [MSHRS-1:0]            o_retry,

    // Installer: pick, fill buffer read, done
    output logic               o_install_any,
    output logic  [MSHR_W-1:0] o_install_pick,
    input  logic               i_install_skip,
    input  logic               i_inst_read,
    input  logic  [MSHR_W-1:0] i_inst_mshr,
    output logic               o_inst_read_gnt,
    output line_t              o_fill_data,
    input  logic               i_installed,
    input  logic  [ WAY_W-1:0] i_installed_way,

    // Release after the last waiter
    input logic              i_release,
    input logic [MSHR_W-1:0] i_release_idx,

    // Write-back buffer entries hold back fetches of their line
    input logic     [WB_ENTRIES-1:0] i_wb_valid,
    input ctr_idx_t [WB_ENTRIES-1:0] i_wb_line,

    // Fetches and verify walks
    output logic      o_fetch_valid,
    input  logic      i_fetch_ready,
    output dn_req_t   o_fetch,
    input  logic      i_dn_rsp_valid,
    input  dn_rsp_t   i_dn_rsp,
    output logic      o_verify_valid,
    input  logic      i_verify_ready,
    output walk_req_t o_verify,
    input  logic      i_walk_rsp_valid,
    input  walk_rsp_t i_walk_rsp,

    // Fill whose retries ran out
    output logic       o_fatal,
    output line_addr_t o_fatal_line
);

  localparam int unsigned HALF_W = LINE_BITS / 2;
  localparam int unsigned RETRY_W = $clog2(RETRIES + 1);

  typedef enum logic [3:0] {
    M_IDLE,
    M_WAIT_WB,
    M_FETCH,
    M_READ,
    M_VERIFY,
    M_WALK,
    M_INSTALL,
    M_REPLAY,
    M_ERROR
  } mshr_state_e;

  typedef enum logic [1:0] {
    FB_NONE,
    FB_VERIFY,
    FB_INSTALL
  } fb_dest_e;

  mshr_state_e [MSHRS-1:0] state_r;
  ctr_idx_t [MSHRS-1:0] line_r;
  logic [MSHRS-1:0][WAY_W-1:0] way_r;
  logic [MSHRS-1:0][1:0] beats_r;
  logic [MSHRS-1:0] err_r;
  logic [MSHRS-1:0] retry_r;
  logic [MSHRS-1:0][RETRY_W-1:0] retries_r;

  always_comb begin
    o_free_any = 1'b0;
    o_free_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      o_valid[m]  = (state_r[m] != M_IDLE);
      o_replay[m] = (state_r[m] == M_REPLAY) || (state_r[m] == M_ERROR);
      o_error[m]  = (state_r[m] == M_ERROR);
      if (state_r[m] == M_IDLE) begin
        o_free_any = 1'b1;
        o_free_idx = MSHR_W'(m);
      end
    end
  end

  assign o_line  = line_r;
  assign o_way   = way_r;
  assign o_retry = retry_r;

  // Fill buffer, one RAM per beat
  logic fill_rsp;
  logic fill_rsp_ok;
  logic fill_last;
  logic fill_bad;
  logic fill_retry;
  logic fill_fatal;
  logic [MSHR_W-1:0] fill_idx;
  logic fb_read;
  logic [MSHR_W-1:0] fb_read_idx;
  fb_dest_e fb_dest_r;
  logic [MSHR_W-1:0] fb_dest_idx_r;
  logic [HALF_W-1:0] fb_lo_rdata;
  logic [HALF_W-1:0] fb_hi_rdata;

  assign fill_rsp = i_dn_rsp_valid && !i_dn_rsp.tag[JOB_W-1] && !i_dn_rsp.write;
  assign fill_rsp_ok = (i_dn_rsp.resp == RESP_OKAY) || (i_dn_rsp.resp == RESP_EXOKAY);
  assign fill_idx = MSHR_W'(i_dn_rsp.tag[MSHR_W-1:0]);
  assign fill_last = fill_rsp && beats_r[fill_idx][i_dn_rsp.beat^1'b1];
  assign fill_bad = err_r[fill_idx] || !fill_rsp_ok;

  // Retry only a fill that an edge rewrite waits on, counting one that joins in this cycle
  assign fill_retry = retry_r[fill_idx] || (i_merge_retry && i_merge_idx == fill_idx);
  assign fill_fatal = fill_last && fill_bad && fill_retry
                      && (retries_r[fill_idx] == RETRY_W'(RETRIES));

  ume_ram_1p #(
      .DEPTH(MSHRS),
      .WIDTH(HALF_W)
  ) u_fill_lo (
      .i_clk  (i_clk),
      .i_en   ((fill_rsp && !i_dn_rsp.beat) || fb_read),
      .i_we   (fill_rsp),
      .i_addr (fill_rsp ? fill_idx : fb_read_idx),
      .i_wdata(i_dn_rsp.data),
      .o_rdata(fb_lo_rdata)
  );

  ume_ram_1p #(
      .DEPTH(MSHRS),
      .WIDTH(HALF_W)
  ) u_fill_hi (
      .i_clk  (i_clk),
      .i_en   ((fill_rsp && i_dn_rsp.beat) || fb_read),
      .i_we   (fill_rsp),
      .i_addr (fill_rsp ? fill_idx : fb_read_idx),
      .i_wdata(i_dn_rsp.data),
      .o_rdata(fb_hi_rdata)
  );

  assign o_fill_data = {fb_hi_rdata, fb_lo_rdata};

  // Pick MSHRs for fetch, verify and install
  logic fetch_next_any;
  logic [MSHR_W-1:0] fetch_next_pick;
  logic fetch_any_r;
  logic [MSHR_W-1:0] fetch_pick_r;
  logic fetch_load;
  logic verify_any;
  logic [MSHR_W-1:0] verify_pick;
  logic [MSHR_W-1:0] install_ptr_r;

  always_comb begin
    fetch_next_any = 1'b0;
    fetch_next_pick = '0;
    verify_any = 1'b0;
    verify_pick = '0;
    o_install_any = 1'b0;
    o_install_pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if ((state_r[m] == M_FETCH) && !(fetch_load && fetch_pick_r == MSHR_W'(m))) begin
        fetch_next_any  = 1'b1;
        fetch_next_pick = MSHR_W'(m);
      end
      if (state_r[m] == M_VERIFY) begin
        verify_any  = 1'b1;
        verify_pick = MSHR_W'(m);
      end
    end

    // Start after the last MSHR installed or skipped, so none waits behind newer ones
    for (int k = MSHRS - 1; k >= 0; k--) begin
      logic [MSHR_W-1:0] m;
      m = install_ptr_r + MSHR_W'(k);
      if (state_r[m] == M_INSTALL) begin
        o_install_any  = 1'b1;
        o_install_pick = m;
      end
    end
  end

  // Register the fetch pick, so the address adder starts from a flop. An MSHR
  // leaves M_FETCH only when it is loaded, so a pick made a cycle earlier and
  // not loaded since is still waiting.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_any_r  <= 1'b0;
      fetch_pick_r <= '0;
    end else begin
      fetch_any_r  <= fetch_next_any;
      fetch_pick_r <= fetch_next_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      install_ptr_r <= '0;
    end else if (i_install_skip || i_installed) begin
      install_ptr_r <= i_inst_mshr + 1'b1;
    end
  end

  // A fetch waits while the line still sits in the write-back buffer, which also
  // covers its update walk, so a refetch never meets a parent holding the old MAC
  logic [MSHRS-1:0] wb_blocked;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      wb_blocked[m] = 1'b0;
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (i_wb_valid[e] && i_wb_line[e] == line_r[m]) begin
          wb_blocked[m] = 1'b1;
        end
      end
    end
  end

  // Fetch request register
  logic fetch_valid_r;
  dn_req_t fetch_r;

  assign fetch_load = fetch_any_r && (!fetch_valid_r || i_fetch_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else if (fetch_load) begin
      fetch_valid_r <= 1'b1;
    end else if (i_fetch_ready) begin
      fetch_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_load) begin
      fetch_r.cls <= DN_META_RD;
      fetch_r.tag <= {1'b0, (JOB_W - 1)'(fetch_pick_r)};
      fetch_r.line_addr <= line_addr_t'(ctr_line_addr(
          i_meta_base, line_r[fetch_pick_r]
      ) >> LINE_OFS_W);
      fetch_r.data <= '0;
      fetch_r.strb <= '0;
    end
  end

  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch = fetch_r;

  // Fill buffer reads: the installer first, then the verify register
  logic verify_valid_r;
  walk_req_t verify_r;
  logic verify_read;

  assign o_inst_read_gnt = i_inst_read && !fill_rsp;
  assign verify_read = verify_any && !verify_valid_r && (fb_dest_r != FB_VERIFY) && !fill_rsp
                       && !i_inst_read;
  assign fb_read = o_inst_read_gnt || verify_read;
  assign fb_read_idx = o_inst_read_gnt ? i_inst_mshr : verify_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_dest_r <= FB_NONE;
    end else if (o_inst_read_gnt) begin
      fb_dest_r <= FB_INSTALL;
    end else if (verify_read) begin
      fb_dest_r <= FB_VERIFY;
    end else begin
      fb_dest_r <= FB_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    fb_dest_idx_r <= fb_read_idx;
  end

  // Verify request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verify_valid_r <= 1'b0;
    end else if (fb_dest_r == FB_VERIFY) begin
      verify_valid_r <= 1'b1;
    end else if (i_verify_ready) begin
      verify_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fb_dest_r == FB_VERIFY) begin
      verify_r.tag <= {1'b0, (JOB_W - 1)'(fb_dest_idx_r)};
      verify_r.op <= WALK_VERIFY;
      verify_r.index <= line_r[fb_dest_idx_r];
      verify_r.block <= o_fill_data;
    end
  end

  assign o_verify_valid = verify_valid_r;
  assign o_verify = verify_r;

  logic verify_rsp;
  logic [MSHR_W-1:0] verify_rsp_idx;
  logic unused_walk_level;

  assign verify_rsp = i_walk_rsp_valid && !i_walk_rsp.tag[JOB_W-1] && (i_walk_rsp.op == WALK_VERIFY);
  assign verify_rsp_idx = MSHR_W'(i_walk_rsp.tag[MSHR_W-1:0]);
  assign unused_walk_level = ^i_walk_rsp.level;

  // MSHR state machines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: M_IDLE};
      beats_r <= '0;
      err_r   <= '0;
      retry_r <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        case (state_r[m])
          M_WAIT_WB: begin
            if (!wb_blocked[m]) begin
              state_r[m] <= M_FETCH;
            end
          end
          M_FETCH: begin
            if (fetch_load && fetch_pick_r == MSHR_W'(m)) begin
              state_r[m] <= M_READ;
              beats_r[m] <= '0;
              err_r[m]   <= 1'b0;
            end
          end
          M_READ: begin
            if (fill_rsp && fill_idx == MSHR_W'(m)) begin
              beats_r[m][i_dn_rsp.beat] <= 1'b1;
              err_r[m] <= fill_bad;
              if (fill_last) begin
                if (!fill_bad) begin
                  state_r[m] <= M_VERIFY;
                end else if (!fill_retry || fill_fatal) begin
                  state_r[m] <= M_ERROR;
                end else begin
                  state_r[m] <= M_FETCH;
                end
              end
            end
          end
          M_VERIFY: begin
            if (verify_read && verify_pick == MSHR_W'(m)) begin
              state_r[m] <= M_WALK;
            end
          end
          M_WALK: begin
            if (verify_rsp && verify_rsp_idx == MSHR_W'(m)) begin
              state_r[m] <= i_walk_rsp.fail ? M_ERROR : M_INSTALL;
            end
          end
          M_INSTALL: begin
            if (i_installed && i_inst_mshr == MSHR_W'(m)) begin
              state_r[m] <= M_REPLAY;
            end
          end
          default: begin
          end
        endcase

        if (i_merge_retry && i_merge_idx == MSHR_W'(m)) begin
          retry_r[m] <= 1'b1;
        end
        if (i_release && i_release_idx == MSHR_W'(m)) begin
          state_r[m] <= M_IDLE;
        end
        if (i_alloc && o_free_idx == MSHR_W'(m)) begin
          state_r[m] <= M_WAIT_WB;
          retry_r[m] <= i_alloc_retry;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < MSHRS; m++) begin
      if (fill_last && fill_idx == MSHR_W'(m)) begin
        retries_r[m] <= (fill_bad && fill_retry && !fill_fatal) ? retries_r[m] + 1'b1 : '0;
      end
      if (i_alloc && o_free_idx == MSHR_W'(m)) begin
        line_r[m] <= i_alloc_line;
        retries_r[m] <= '0;
      end
      if (i_installed && i_inst_mshr == MSHR_W'(m)) begin
        way_r[m] <= i_installed_way;
      end
    end
  end

  // Report a fill that ran out of retries, with its address a cycle later
  logic fatal_r;
  logic [MSHR_W-1:0] fatal_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_r <= 1'b0;
    end else begin
      fatal_r <= fill_fatal;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_fatal) begin
      fatal_idx_r <= fill_idx;
    end
  end

  assign o_fatal = fatal_r;
  assign o_fatal_line = line_addr_t'(ctr_line_addr(i_meta_base, line_r[fatal_idx_r]) >> LINE_OFS_W);

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_any_r |-> state_r[fetch_pick_r] == M_FETCH)
  else $error("ctr_fill: registered fetch pick left M_FETCH");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      o_fetch
  ))
  else $error("ctr_fill: fetch changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verify_valid && !i_verify_ready |=> o_verify_valid && $stable(
      o_verify
  ))
  else $error("ctr_fill: verify request changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_rsp |-> state_r[fill_idx] == M_READ && !beats_r[fill_idx][i_dn_rsp.beat])
  else $error("ctr_fill: fill beat for an MSHR that is not reading");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) verify_rsp |-> state_r[verify_rsp_idx] == M_WALK)
  else $error("ctr_fill: verify answer for an MSHR that is not walking");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_any)
  else $error("ctr_fill: allocation with every MSHR busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_replay[i_release_idx])
  else $error("ctr_fill: MSHR released before its fill ended");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge_retry |-> o_valid[i_merge_idx] && !(o_error[i_merge_idx] && !retry_r[i_merge_idx]))
  else $error("ctr_fill: retry joined a fill that already failed");

endmodule
