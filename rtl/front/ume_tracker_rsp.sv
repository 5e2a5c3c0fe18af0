// Tracker completions

module ume_tracker_rsp
  import ume_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read entries
    input logic                                          i_rd_alloc,
    input logic      [    RD_IDX_W-1:0]                  i_rd_alloc_idx,
    input logic      [        ID_W-1:0]                  i_rd_alloc_id,
    input logic      [READ_ENTRIES-1:0]                  i_rd_done,
    input logic      [READ_ENTRIES-1:0][READ_ENTRIES-1:0] i_rd_same_id,
    input logic      [READ_ENTRIES-1:0][READ_ENTRIES-1:0] i_rd_older,
    input logic      [READ_ENTRIES-1:0][        ID_W-1:0] i_rd_id,
    input logic      [READ_ENTRIES-1:0]                  i_rd_last,
    input trk_cls_e  [READ_ENTRIES-1:0]                  i_rd_cls,
    input axi_resp_e [READ_ENTRIES-1:0]                  i_rd_resp,

    // Read line and pad buffers, read in the cycle after the issue
    input  logic                i_port_busy,
    output logic                o_read,
    output logic [RD_IDX_W-1:0] o_issue_idx,
    input  line_t               i_rbuf_rdata,
    input  line_t               i_rpad_rdata,

    // Write entries
    input logic      [WRITE_ENTRIES-1:0]                   i_wr_done,
    input logic      [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] i_wr_same_id,
    input logic      [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] i_wr_older,
    input axi_resp_e [WRITE_ENTRIES-1:0]                   i_wr_resp,

    // Completions, in allocation order per ID
    output logic                o_rd_rsp_valid,
    input  logic                i_rd_rsp_ready,
    output logic [RD_IDX_W-1:0] o_rd_rsp_idx,
    output line_t               o_rd_rsp_data,
    output axi_resp_e           o_rd_rsp_resp,
    output logic                o_wr_rsp_valid,
    output logic [WR_IDX_W-1:0] o_wr_rsp_idx,
    output axi_resp_e           o_wr_rsp_resp
);

  logic [READ_ENTRIES-1:0] rsp_out_r;
  logic [READ_ENTRIES-1:0] rsp_want;
  logic [READ_ENTRIES-1:0] rsp_grant;
  logic [READ_ENTRIES-1:0] rsp_lock_ok_r;
  logic [READ_ENTRIES-1:0] rsp_lock_ok_nxt;
  logic [ID_W-1:0] issue_id;
  logic issue_last;
  logic rsp_lock_nxt;
  logic rsp_pick_valid;
  logic issue;
  logic [RD_IDX_W-1:0] rsp_out_idx_r;
  logic rsp_lock_r;
  logic [ID_W-1:0] rsp_lock_id_r;
  logic rsp_pending_r;
  logic rsp_hold_r;
  line_t rsp_hold_data_r;
  axi_resp_e rsp_resp_r;
  logic rsp_plain_r;
  logic rsp_zero_r;
  line_t rsp_data;

  // Answer an entry once the older entries of its ID have answered, and
  // once a burst has started, only its next line. The entry being taken
  // counts as gone, so the next one is read while it leaves.
  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      rsp_want[e] = i_rd_done[e] && !rsp_out_r[e] && ((i_rd_same_id[e] & ~rsp_out_r) == '0) &&
          rsp_lock_ok_r[e];
    end
  end

  // Pick the oldest wanted entry as a one-hot grant
  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      rsp_grant[e] = rsp_want[e] && ((rsp_want & i_rd_older[e]) == '0);
    end
  end

  assign rsp_pick_valid = (rsp_want != '0);

  // Encode the grant for the buffer read address
  always_comb begin
    o_issue_idx = '0;
    for (int unsigned e = 0; e < READ_ENTRIES; e++) begin
      o_issue_idx |= rsp_grant[e] ? RD_IDX_W'(e) : '0;
    end
  end

  // Hashing goes first on the shared read port, because every later step
  // waits for it
  assign issue = rsp_pick_valid && (!rsp_pending_r || i_rd_rsp_ready) && !rsp_hold_r &&
      !i_port_busy;
  assign o_rd_rsp_idx = rsp_out_idx_r;

  // Read the picked line whether or not the front end takes the current one,
  // so the late ready drives no buffer enable. The line out is kept in the
  // hold register, and a line read but not issued is read again.
  assign o_read = rsp_pick_valid && !rsp_hold_r && !i_port_busy;

  // Match every entry against the next burst lock a cycle ahead, so the
  // pick reads one flop per entry instead of an ID compare. Both outcomes
  // are formed before the issue is known, because the issue waits on the
  // shared hash port's ready and must only pick one.
  logic [READ_ENTRIES-1:0][ID_W-1:0] entry_id;
  logic [READ_ENTRIES-1:0] lock_ok_issue;
  logic [READ_ENTRIES-1:0] lock_ok_hold;

  always_comb begin
    issue_id = '0;
    for (int e = 0; e < READ_ENTRIES; e++) begin
      issue_id |= rsp_grant[e] ? i_rd_id[e] : '0;
    end
    issue_last = (rsp_grant & i_rd_last) != '0;
    rsp_lock_nxt = issue ? !issue_last : rsp_lock_r;
  end

  // Compare against the issued and the held lock
  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      entry_id[e] = (i_rd_alloc && (i_rd_alloc_idx == RD_IDX_W'(e))) ? i_rd_alloc_id : i_rd_id[e];
      lock_ok_issue[e] = issue_last || (entry_id[e] == issue_id);
      lock_ok_hold[e] = !rsp_lock_r || (entry_id[e] == rsp_lock_id_r);
    end
  end

  assign rsp_lock_ok_nxt = issue ? lock_ok_issue : lock_ok_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_lock_ok_r <= '1;
    end else if (issue || i_rd_alloc) begin
      rsp_lock_ok_r <= rsp_lock_ok_nxt;
    end
  end

  // Keep the entry on the way out as a one-hot mask. It is set on issue and
  // cleared when the line leaves without a new issue, so the want terms read
  // a flop and not a decoder on the critical buffer read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_out_r <= '0;
    end else if (issue) begin
      rsp_out_r <= rsp_grant;
    end else if (i_rd_rsp_ready) begin
      rsp_out_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_pending_r <= 1'b0;
      rsp_hold_r <= 1'b0;
      rsp_lock_r <= 1'b0;
    end else begin
      rsp_pending_r <= issue;
      rsp_lock_r <= rsp_lock_nxt;
      if (rsp_pending_r && !i_rd_rsp_ready) begin
        rsp_hold_r <= 1'b1;
      end else if (i_rd_rsp_ready) begin
        rsp_hold_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rsp_out_idx_r <= o_issue_idx;
      rsp_lock_id_r <= issue_id;
      rsp_resp_r  <= i_rd_resp[o_issue_idx];
      rsp_plain_r <= (i_rd_cls[o_issue_idx] == TRK_PROT);
      rsp_zero_r  <= (i_rd_resp[o_issue_idx] != RESP_OKAY);
    end
    if (rsp_pending_r) begin
      rsp_hold_data_r <= rsp_data;
    end
  end

  assign rsp_data = rsp_zero_r ? '0 : (i_rbuf_rdata ^ (rsp_plain_r ? i_rpad_rdata : '0));
  assign o_rd_rsp_valid = rsp_pending_r || rsp_hold_r;
  assign o_rd_rsp_data = rsp_hold_r ? rsp_hold_data_r : rsp_data;
  assign o_rd_rsp_resp = rsp_resp_r;

  // Answer a write line once the older lines of its ID have answered
  logic [WRITE_ENTRIES-1:0] wr_rsp_want;

  always_comb begin
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      wr_rsp_want[e] = i_wr_done[e] && (i_wr_same_id[e] == '0);
    end
  end

  ume_tracker_pick #(
      .ENTRIES(WRITE_ENTRIES)
  ) u_wr_pick (
      .i_want (wr_rsp_want),
      .i_older(i_wr_older),
      .o_valid(o_wr_rsp_valid),
      .o_idx  (o_wr_rsp_idx)
  );

  assign o_wr_rsp_resp = i_wr_resp[o_wr_rsp_idx];

`ifndef SYNTHESIS
  logic [READ_ENTRIES-1:0] rsp_lock_match;

  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      rsp_lock_match[e] = (i_rd_id[e] == rsp_lock_id_r);
    end
  end

  a_rd_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_rsp_valid && !i_rd_rsp_ready |=> o_rd_rsp_valid && $stable(
      {o_rd_rsp_data, o_rd_rsp_resp}
  ));

  a_rsp_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rsp_grant));
  // Entries that never held a request have no ID, so check completed ones
  a_rsp_lock_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_done & (rsp_lock_ok_r ^ ~({READ_ENTRIES{rsp_lock_r}} & ~rsp_lock_match))) == '0);
  a_rsp_out_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_out_r == ((rsp_pending_r || rsp_hold_r) ? (READ_ENTRIES'(1) << rsp_out_idx_r) : '0));

  // Nothing is lost or duplicated: every completion is a complete entry with
  // nothing outstanding, and no older entry of its ID is still waiting
  a_rd_rsp_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_rsp_valid |-> i_rd_done[rsp_out_idx_r] && (i_rd_same_id[rsp_out_idx_r] == '0));
  a_wr_rsp_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_rsp_valid |-> i_wr_done[o_wr_rsp_idx] && (i_wr_same_id[o_wr_rsp_idx] == '0));
`endif

endmodule
