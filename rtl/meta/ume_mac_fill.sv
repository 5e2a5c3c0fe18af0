// MAC cache MSHRs and fills

module ume_mac_fill
  import ume_pkg::*;
#(
    parameter int unsigned MSHRS = MAC_MSHRS,
    parameter int unsigned WAYS = MAC_WAYS,
    parameter int unsigned WB_ENTRIES = 4,
    parameter int unsigned RETRIES = DN_RETRIES,
    localparam int unsigned MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned MLINE_W = WIN_LINE_W - 3
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [PAGE_ADDR_W-1:0] i_meta_base,

    // Allocation by the lookup stage
    input  logic               i_alloc,
    input  logic [MLINE_W-1:0] i_alloc_mline,
    input  logic               i_alloc_no_fetch,
    input  logic               i_alloc_pin,
    input  logic               i_alloc_retry,
    input  logic [  WAY_W-1:0] i_alloc_way,
    output logic               o_free_any,
    output logic [ MSHR_W-1:0] o_free_idx,

    // A re-encryption request or a write joins an open MSHR
    input logic              i_merge_retry,
    input logic              i_merge_write,
    input logic [MSHR_W-1:0] i_merge_idx,

    // MSHR view
    output logic [MSHRS-1:0]              o_valid,
    output logic [MSHRS-1:0][MLINE_W-1:0] o_mline,
    output logic [MSHRS-1:0][  WAY_W-1:0] o_way,
    output logic [MSHRS-1:0]              o_replay,
    output logic [MSHRS-1:0]              o_error,
    output logic [MSHRS-1:0]              o_fetched,
    output logic [MSHRS-1:0]              o_pinned,
    output logic [MSHRS-1:0]              o_retry,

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

    // Replay found a tag missing, or the last waiter left
    input logic              i_refetch,
    input logic              i_release,
    input logic [MSHR_W-1:0] i_replay_idx,

    // Write-back buffer entries hold back fetches of their line
    input logic       [WB_ENTRIES-1:0] i_wb_valid,
    input line_addr_t [WB_ENTRIES-1:0] i_wb_line_addr,

    // Fetches
    output logic    o_fetch_valid,
    input  logic    i_fetch_ready,
    output dn_req_t o_fetch,
    input  logic    i_dn_rsp_valid,
    input  dn_rsp_t i_dn_rsp,

    // Fill that ran out of retries
    output logic       o_fatal,
    output line_addr_t o_fatal_line
);

  localparam int unsigned HALF_W = LINE_BITS / 2;
  localparam int unsigned RETRY_W = $clog2(RETRIES + 1);

  typedef enum logic [2:0] {
    M_IDLE,
    M_WAIT_WB,
    M_FETCH,
    M_READ,
    M_INSTALL,
    M_REPLAY,
    M_ERROR
  } mshr_state_e;

  mshr_state_e [MSHRS-1:0] state_r;
  logic [MSHRS-1:0][MLINE_W-1:0] mline_r;
  line_addr_t [MSHRS-1:0] addr_r;
  logic [MSHRS-1:0][WAY_W-1:0] way_r;
  logic [MSHRS-1:0] fetched_r;
  logic [MSHRS-1:0] pin_r;
  logic [MSHRS-1:0] retry_r;
  logic [MSHRS-1:0][RETRY_W-1:0] retries_r;
  logic [MSHRS-1:0][1:0] beats_r;
  logic [MSHRS-1:0] err_r;
  logic [MSHRS-1:0] write_r;
  logic [MSHRS-1:0] failed_r;

  always_comb begin
    o_free_any = 1'b0;
    o_free_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      o_valid[m]  = (state_r[m] != M_IDLE);
      o_replay[m] = (state_r[m] == M_REPLAY) || (state_r[m] == M_ERROR);
      o_error[m]  = failed_r[m] && (state_r[m] != M_IDLE);
      if (state_r[m] == M_IDLE) begin
        o_free_any = 1'b1;
        o_free_idx = MSHR_W'(m);
      end
    end
  end

  assign o_mline = mline_r;
  assign o_way = way_r;
  assign o_fetched = fetched_r;
  assign o_pinned = pin_r;
  assign o_retry = retry_r;

  // Fill buffer, one RAM per beat
  logic fill_rsp;
  logic fill_rsp_ok;
  logic fill_last;
  logic fill_bad;
  logic fill_retry;
  logic fill_write;
  logic fill_fatal;
  logic [MSHR_W-1:0] fill_idx;
  logic [HALF_W-1:0] fb_lo_rdata;
  logic [HALF_W-1:0] fb_hi_rdata;

  assign fill_rsp = i_dn_rsp_valid && !i_dn_rsp.tag[JOB_W-1] && !i_dn_rsp.write;
  assign fill_rsp_ok = (i_dn_rsp.resp == RESP_OKAY) || (i_dn_rsp.resp == RESP_EXOKAY);
  assign fill_idx = MSHR_W'(i_dn_rsp.tag[MSHR_W-1:0]);
  assign fill_last = fill_rsp && beats_r[fill_idx][i_dn_rsp.beat^1'b1];
  assign fill_bad = err_r[fill_idx] || !fill_rsp_ok;

  // Retry only a fill that re-encryption waits on, counting a request that joins in this cycle
  assign fill_retry = retry_r[fill_idx] || (i_merge_retry && i_merge_idx == fill_idx);
  assign fill_write = write_r[fill_idx] || (i_merge_write && i_merge_idx == fill_idx);
  assign fill_fatal = fill_last && fill_bad && fill_retry
                      && (retries_r[fill_idx] == RETRY_W'(RETRIES));
  assign o_inst_read_gnt = i_inst_read && !fill_rsp;

  ume_ram_1p #(
      .DEPTH(MSHRS),
      .WIDTH(HALF_W)
  ) u_fill_lo (
      .i_clk  (i_clk),
      .i_en   ((fill_rsp && !i_dn_rsp.beat) || o_inst_read_gnt),
      .i_we   (fill_rsp),
      .i_addr (fill_rsp ? fill_idx : i_inst_mshr),
      .i_wdata(i_dn_rsp.data),
      .o_rdata(fb_lo_rdata)
  );

  ume_ram_1p #(
      .DEPTH(MSHRS),
      .WIDTH(HALF_W)
  ) u_fill_hi (
      .i_clk  (i_clk),
      .i_en   ((fill_rsp && i_dn_rsp.beat) || o_inst_read_gnt),
      .i_we   (fill_rsp),
      .i_addr (fill_rsp ? fill_idx : i_inst_mshr),
      .i_wdata(i_dn_rsp.data),
      .o_rdata(fb_hi_rdata)
  );

  assign o_fill_data = {fb_hi_rdata, fb_lo_rdata};

  // Pick MSHRs for fetch and install
  logic fetch_any;
  logic [MSHR_W-1:0] fetch_pick;
  logic [MSHR_W-1:0] install_ptr_r;

  always_comb begin
    fetch_any = 1'b0;
    fetch_pick = '0;
    o_install_any = 1'b0;
    o_install_pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (state_r[m] == M_FETCH) begin
        fetch_any  = 1'b1;
        fetch_pick = MSHR_W'(m);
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      install_ptr_r <= '0;
    end else if (i_install_skip || i_installed) begin
      install_ptr_r <= i_inst_mshr + 1'b1;
    end
  end

  // A fetch waits while its line sits in the write-back buffer
  logic [MSHRS-1:0] wb_blocked;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      wb_blocked[m] = 1'b0;
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (i_wb_valid[e] && i_wb_line_addr[e] == addr_r[m]) begin
          wb_blocked[m] = 1'b1;
        end
      end
    end
  end

  // Fetch request register
  logic fetch_valid_r;
  dn_req_t fetch_r;
  logic fetch_load;

  assign fetch_load = fetch_any && (!fetch_valid_r || i_fetch_ready);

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
      fetch_r.tag <= {1'b0, (JOB_W - 1)'(fetch_pick)};
      fetch_r.line_addr <= addr_r[fetch_pick];
      fetch_r.data <= '0;
      fetch_r.strb <= '0;
    end
  end

  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch = fetch_r;

  // MSHR state machines. A failed fill for the tracker alone ends in error answers at once,
  // while one that re-encryption waits on is retried, because the page already owns its new
  // major and a lost tag would read as tampering later. A failed fill that a write waits on
  // still installs its line, without fetched tags, because the write was answered when its
  // tag was taken and the tag must reach DRAM.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: M_IDLE};
      beats_r <= '0;
      err_r <= '0;
      fetched_r <= '0;
      pin_r <= '0;
      retry_r <= '0;
      write_r <= '0;
      failed_r <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        case (state_r[m])
          M_WAIT_WB: begin
            if (!wb_blocked[m]) begin
              state_r[m] <= M_FETCH;
            end
          end
          M_FETCH: begin
            if (fetch_load && fetch_pick == MSHR_W'(m)) begin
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
                  state_r[m]   <= M_INSTALL;
                  fetched_r[m] <= 1'b1;
                end else if (!fill_retry || fill_fatal) begin
                  state_r[m]  <= fill_write ? M_INSTALL : M_ERROR;
                  failed_r[m] <= 1'b1;
                end else begin
                  state_r[m] <= M_FETCH;
                end
              end
            end
          end
          M_INSTALL: begin
            if (i_installed && i_inst_mshr == MSHR_W'(m)) begin
              state_r[m] <= M_REPLAY;
              fetched_r[m] <= 1'b0;
              pin_r[m] <= 1'b1;
            end
          end
          M_REPLAY: begin
            if (i_refetch && i_replay_idx == MSHR_W'(m)) begin
              state_r[m] <= M_WAIT_WB;
            end
          end
          default: begin
          end
        endcase

        if (i_merge_retry && i_merge_idx == MSHR_W'(m)) begin
          retry_r[m] <= 1'b1;
        end
        if (i_merge_write && i_merge_idx == MSHR_W'(m)) begin
          write_r[m] <= 1'b1;
        end
        if (i_release && i_replay_idx == MSHR_W'(m)) begin
          state_r[m] <= M_IDLE;
        end
        if (i_alloc && o_free_idx == MSHR_W'(m)) begin
          state_r[m] <= i_alloc_no_fetch ? M_INSTALL : M_WAIT_WB;
          fetched_r[m] <= 1'b0;
          pin_r[m] <= i_alloc_pin;
          retry_r[m] <= i_alloc_retry;
          write_r[m] <= i_alloc_no_fetch;
          failed_r[m] <= 1'b0;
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
        mline_r[m] <= i_alloc_mline;
        addr_r[m] <= line_addr_t'(mac_line_addr(
            i_meta_base, {i_alloc_mline, 3'b000}
        ) >> LINE_OFS_W);
        way_r[m] <= i_alloc_way;
        retries_r[m] <= '0;
      end
      if (i_installed && i_inst_mshr == MSHR_W'(m)) begin
        way_r[m] <= i_installed_way;
      end
    end
  end

  // Report a fill that ran out of retries
  logic fatal_r;
  line_addr_t fatal_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fatal_r <= 1'b0;
    end else begin
      fatal_r <= fill_fatal;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_fatal) begin
      fatal_line_r <= addr_r[fill_idx];
    end
  end

  assign o_fatal = fatal_r;
  assign o_fatal_line = fatal_line_r;

  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      o_fetch
  ))
  else $error("mac_fill: fetch changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_rsp |-> state_r[fill_idx] == M_READ && !beats_r[fill_idx][i_dn_rsp.beat])
  else $error("mac_fill: fill beat for an MSHR that is not reading");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_any)
  else $error("mac_fill: allocation with every MSHR busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_replay[i_replay_idx])
  else $error("mac_fill: MSHR released before its fill ended");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refetch |-> state_r[i_replay_idx] == M_REPLAY)
  else $error("mac_fill: refetch for an MSHR that is not replaying");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inst_read |-> fetched_r[i_inst_mshr])
  else $error("mac_fill: install reads a fill that never arrived");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge_retry |-> o_valid[i_merge_idx] && !(o_error[i_merge_idx] && !retry_r[i_merge_idx]))
  else $error("mac_fill: re-encryption joined a fill that failed without retries");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge_write |-> o_valid[i_merge_idx] && !o_error[i_merge_idx])
  else $error("mac_fill: write joined a failed fill");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refetch |-> !failed_r[i_replay_idx])
  else $error("mac_fill: failed fill sent to fetch again");

endmodule
