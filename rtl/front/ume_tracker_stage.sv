// Tracker hash, merge and downstream requests

module ume_tracker_stage
  import ume_pkg::*;
  import ume_tracker_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_two,

    // Entries that want a hash, the stage or a downstream read, and their age
    input logic [ READ_ENTRIES-1:0]                     i_rd_gh_want,
    input logic [WRITE_ENTRIES-1:0]                     i_wr_old_gh_want,
    input logic [WRITE_ENTRIES-1:0]                     i_wr_stage_want,
    input logic [ READ_ENTRIES-1:0]                     i_rd_dn_want,
    input logic [WRITE_ENTRIES-1:0]                     i_wr_old_dn_want,
    input logic [ READ_ENTRIES-1:0][ READ_ENTRIES-1:0] i_rd_older,
    input logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] i_wr_older,

    // Entry fields
    input logic       [WRITE_ENTRIES-1:0]                 i_wr_partial,
    input logic       [WRITE_ENTRIES-1:0]                 i_wr_staged,
    input trk_cls_e   [WRITE_ENTRIES-1:0]                 i_wr_cls,
    input logic       [WRITE_ENTRIES-1:0][LINE_BYTES-1:0] i_wr_strb,
    input key_id_t    [ READ_ENTRIES-1:0]                 i_rd_key,
    input key_id_t    [WRITE_ENTRIES-1:0]                 i_wr_key,
    input line_addr_t [ READ_ENTRIES-1:0]                 i_rd_line_addr,
    input line_addr_t [WRITE_ENTRIES-1:0]                 i_wr_line_addr,
    input logic       [ READ_ENTRIES-1:0]                 i_rd_chan,
    input logic       [WRITE_ENTRIES-1:0]                 i_wr_chan,

    // Buffer data, read in the cycle after the issue
    input line_t i_rbuf_rdata,
    input line_t i_wbuf_rdata,
    input line_t i_wpad_rdata,
    input line_t i_obuf_rdata,
    input line_t i_opad_rdata,

    // Work issued this cycle
    output logic                              o_gh_rd_issue,
    output logic [RD_IDX_W-1:0]               o_rd_gh_idx,
    output logic                              o_gh_old_issue,
    output logic [WR_IDX_W-1:0]               o_old_gh_idx,
    output logic                              o_st_issue,
    output logic [WR_IDX_W-1:0]               o_stage_idx,
    output logic                              o_st_gh_take,
    output logic                              o_st_dn_take,
    output logic                              o_st_unstage,
    output logic [WR_IDX_W-1:0]               o_st_idx,
    output logic [CHANNELS-1:0]               o_dn_take_rd,
    output logic [CHANNELS-1:0][RD_IDX_W-1:0] o_rd_dn_idx,
    output logic [CHANNELS-1:0]               o_dn_take_old,
    output logic [CHANNELS-1:0][WR_IDX_W-1:0] o_old_dn_idx,

    // GHASH unit
    output logic    o_gh_req_valid,
    input  logic    i_gh_req_ready,
    output gh_req_t o_gh_req,
    output logic    o_gh_rsp_ready,

    // Downstream arbiters, one port per channel
    output logic    [CHANNELS-1:0] o_dn_req_valid,
    input  logic    [CHANNELS-1:0] i_dn_req_ready,
    output dn_req_t [CHANNELS-1:0] o_dn_req
);

  logic [RD_IDX_W:0] rd_gh_pick;
  logic [WR_IDX_W:0] old_gh_pick;
  logic [WR_IDX_W:0] wr_stage_pick;
  logic [CHANNELS-1:0][RD_IDX_W:0] rd_dn_pick;
  logic [CHANNELS-1:0][WR_IDX_W:0] old_dn_pick;
  logic [CHANNELS-1:0] dn_refused_r;

  logic gh_rd_pending_r;
  logic [RD_IDX_W-1:0] gh_rd_idx_r;
  logic gh_old_pending_r;
  logic [WR_IDX_W-1:0] gh_old_idx_r;

  logic gh_valid_r;
  gh_req_t gh_req_r;

  // Hash a protected line once both beats, the tag and the mask are in
  ume_tracker_pick #(
      .ENTRIES(READ_ENTRIES)
  ) u_gh_rd_pick (
      .i_want (i_rd_gh_want),
      .i_older(i_rd_older),
      .o_valid(rd_gh_pick[RD_IDX_W]),
      .o_idx  (rd_gh_pick[RD_IDX_W-1:0])
  );

  assign o_gh_rd_issue = rd_gh_pick[RD_IDX_W] && !gh_rd_pending_r && !gh_old_pending_r &&
      (!gh_valid_r || i_gh_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gh_rd_pending_r <= 1'b0;
    end else begin
      gh_rd_pending_r <= o_gh_rd_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_gh_rd_issue) begin
      gh_rd_idx_r <= rd_gh_pick[RD_IDX_W-1:0];
    end
  end

  // Hash the old line of a partial write when no read needs the unit
  ume_tracker_pick #(
      .ENTRIES(WRITE_ENTRIES)
  ) u_gh_old_pick (
      .i_want (i_wr_old_gh_want),
      .i_older(i_wr_older),
      .o_valid(old_gh_pick[WR_IDX_W]),
      .o_idx  (old_gh_pick[WR_IDX_W-1:0])
  );

  assign o_gh_old_issue = old_gh_pick[WR_IDX_W] && !o_gh_rd_issue && !gh_rd_pending_r &&
      !gh_old_pending_r && (!gh_valid_r || i_gh_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gh_old_pending_r <= 1'b0;
    end else begin
      gh_old_pending_r <= o_gh_old_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_gh_old_issue) begin
      gh_old_idx_r <= old_gh_pick[WR_IDX_W-1:0];
    end
  end

  // -------------------------------------------------------------------------
  // Write encryption stage
  // -------------------------------------------------------------------------

  logic st_rd_pending_r;
  logic [WR_IDX_W-1:0] st_rd_idx_r;
  logic st_rd_first_r;
  logic st_rd_prot_r;
  logic st_rd_part_r;
  logic [LINE_BYTES-1:0] st_rd_strb_r;
  logic st_valid_r;
  line_t st_data_r;
  logic [LINE_BYTES-1:0] st_strb_r;
  logic st_need_gh_r;
  logic st_need_dn_r;
  logic st_rd_chan_r;
  logic st_chan_r;
  logic [WRITE_ENTRIES-1:0] st_open;
  logic st_gh_done;
  logic st_free;
  line_t st_plain;

  // With two channels the stage skips writes whose channel refused its last request,
  // and hands back a staged write whose channel keeps refusing when another write can go
  always_comb begin
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      st_open[e] = i_wr_stage_want[e] && !(i_two && dn_refused_r[i_wr_chan[e]]);
    end
  end

  // The old line buffer has one read port, and its hash goes first
  ume_tracker_pick #(
      .ENTRIES(WRITE_ENTRIES)
  ) u_stage_pick (
      .i_want (st_open),
      .i_older(i_wr_older),
      .o_valid(wr_stage_pick[WR_IDX_W]),
      .o_idx  (wr_stage_pick[WR_IDX_W-1:0])
  );

  assign st_gh_done = !st_need_gh_r || o_st_gh_take;
  assign o_st_unstage = i_two && st_valid_r && st_need_dn_r && st_gh_done &&
      dn_refused_r[st_chan_r] && !i_dn_req_ready[st_chan_r] && wr_stage_pick[WR_IDX_W];
  assign st_free = !st_valid_r || (st_gh_done && (!st_need_dn_r || o_st_dn_take || o_st_unstage));
  assign o_st_issue = wr_stage_pick[WR_IDX_W] && !st_rd_pending_r && st_free &&
      !(o_gh_old_issue && i_wr_partial[wr_stage_pick[WR_IDX_W-1:0]]);

  // Merge the strobed bytes onto the decrypted old line
  always_comb begin
    st_plain = i_wbuf_rdata;
    if (st_rd_part_r) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (!st_rd_strb_r[b]) begin
          st_plain[8*b+:8] = i_obuf_rdata[8*b+:8] ^ i_opad_rdata[8*b+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_rd_pending_r <= 1'b0;
      st_rd_chan_r <= 1'b0;
      st_chan_r <= 1'b0;
      st_valid_r <= 1'b0;
      st_need_gh_r <= 1'b0;
      st_need_dn_r <= 1'b0;
    end else begin
      st_rd_pending_r <= o_st_issue;
      if (o_st_issue) begin
        st_rd_chan_r <= i_wr_chan[wr_stage_pick[WR_IDX_W-1:0]];
      end
      if (st_rd_pending_r) begin
        st_chan_r    <= st_rd_chan_r;
        st_valid_r   <= 1'b1;
        st_need_gh_r <= st_rd_first_r && st_rd_prot_r;
        st_need_dn_r <= 1'b1;
      end else begin
        if (o_st_gh_take) begin
          st_need_gh_r <= 1'b0;
        end
        if (o_st_dn_take) begin
          st_need_dn_r <= 1'b0;
        end
        if (st_free) begin
          st_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_st_issue) begin
      st_rd_idx_r   <= wr_stage_pick[WR_IDX_W-1:0];
      st_rd_first_r <= !i_wr_staged[wr_stage_pick[WR_IDX_W-1:0]];
      st_rd_prot_r  <= (i_wr_cls[wr_stage_pick[WR_IDX_W-1:0]] == TRK_PROT);
      st_rd_part_r  <= i_wr_partial[wr_stage_pick[WR_IDX_W-1:0]];
      st_rd_strb_r  <= i_wr_strb[wr_stage_pick[WR_IDX_W-1:0]];
    end
    if (st_rd_pending_r) begin
      o_st_idx  <= st_rd_idx_r;
      st_data_r <= st_plain ^ (st_rd_prot_r ? i_wpad_rdata : '0);
      st_strb_r <= st_rd_prot_r ? '1 : st_rd_strb_r;
    end
  end

  // -------------------------------------------------------------------------
  // GHASH requests
  // -------------------------------------------------------------------------

  logic gh_load_rd;

  assign gh_load_rd = gh_rd_pending_r;
  assign o_st_gh_take = st_valid_r && st_need_gh_r && !gh_rd_pending_r && !o_gh_rd_issue &&
      !gh_old_pending_r && !o_gh_old_issue && (!gh_valid_r || i_gh_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gh_valid_r <= 1'b0;
    end else if (gh_load_rd || gh_old_pending_r || o_st_gh_take) begin
      gh_valid_r <= 1'b1;
    end else if (i_gh_req_ready) begin
      gh_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gh_load_rd) begin
      gh_req_r.job  <= JOB_W'(make_tag(1'b0, IDX_FIELD_W'(gh_rd_idx_r)));
      gh_req_r.key  <= '{tree: 1'b0, slot: i_rd_key[gh_rd_idx_r]};
      gh_req_r.data <= i_rbuf_rdata;
    end else if (gh_old_pending_r) begin
      gh_req_r.job  <= JOB_W'(make_wr_tag(1'b1, OLD_BIT'(gh_old_idx_r)));
      gh_req_r.key  <= '{tree: 1'b0, slot: i_wr_key[gh_old_idx_r]};
      gh_req_r.data <= i_obuf_rdata;
    end else if (o_st_gh_take) begin
      gh_req_r.job  <= JOB_W'(make_tag(1'b1, IDX_FIELD_W'(o_st_idx)));
      gh_req_r.key  <= '{tree: 1'b0, slot: i_wr_key[o_st_idx]};
      gh_req_r.data <= st_data_r;
    end
    gh_req_r.mode <= GH_MODE_LINE;
  end

  assign o_gh_req_valid = gh_valid_r;
  assign o_gh_req = gh_req_r;
  assign o_gh_rsp_ready = 1'b1;

  // -------------------------------------------------------------------------
  // Downstream requests, one register per channel
  // -------------------------------------------------------------------------

  logic [CHANNELS-1:0] dn_valid_r;
  dn_req_t [CHANNELS-1:0] dn_req_r;
  logic [CHANNELS-1:0] dn_free;
  logic [CHANNELS-1:0] dn_turn_wr_r;
  logic [CHANNELS-1:0] dn_st_ready;
  logic [CHANNELS-1:0] dn_st_take;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    logic [READ_ENTRIES-1:0] rd_want;
    logic [WRITE_ENTRIES-1:0] old_want;
    logic valid_r;
    logic turn_wr_r;
    logic refused_r;
    dn_req_t req_r;

    // Split the reads by channel, each oldest first
    always_comb begin
      for (int e = 0; e < READ_ENTRIES; e++) begin
        rd_want[e] = i_rd_dn_want[e] && (i_rd_chan[e] == 1'(c));
      end
      for (int e = 0; e < WRITE_ENTRIES; e++) begin
        old_want[e] = i_wr_old_dn_want[e] && (i_wr_chan[e] == 1'(c));
      end
    end

    // Old line reads of partial writes share the write turn
    ume_tracker_pick #(
        .ENTRIES(READ_ENTRIES)
    ) u_dn_rd_pick (
        .i_want (rd_want),
        .i_older(i_rd_older),
        .o_valid(rd_dn_pick[c][RD_IDX_W]),
        .o_idx  (rd_dn_pick[c][RD_IDX_W-1:0])
    );

    ume_tracker_pick #(
        .ENTRIES(WRITE_ENTRIES)
    ) u_dn_old_pick (
        .i_want (old_want),
        .i_older(i_wr_older),
        .o_valid(old_dn_pick[c][WR_IDX_W]),
        .o_idx  (old_dn_pick[c][WR_IDX_W-1:0])
    );

    assign dn_free[c] = !dn_valid_r[c] || i_dn_req_ready[c];
    assign dn_st_ready[c] = st_valid_r && st_need_dn_r && (st_chan_r == 1'(c));
    assign dn_st_take[c] = dn_free[c] && dn_st_ready[c] &&
        (dn_turn_wr_r[c] || !rd_dn_pick[c][RD_IDX_W]);
    assign o_dn_take_old[c] = dn_free[c] && old_dn_pick[c][WR_IDX_W] && !dn_st_ready[c] &&
        (dn_turn_wr_r[c] || !rd_dn_pick[c][RD_IDX_W]);
    assign o_dn_take_rd[c] = dn_free[c] && rd_dn_pick[c][RD_IDX_W] && !dn_st_take[c] &&
        !o_dn_take_old[c];

    // Load the register, and note a refused request
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r   <= 1'b0;
        turn_wr_r <= 1'b0;
        refused_r <= 1'b0;
      end else begin
        if (dn_st_take[c] || o_dn_take_old[c] || o_dn_take_rd[c]) begin
          valid_r   <= 1'b1;
          turn_wr_r <= o_dn_take_rd[c];
        end else if (i_dn_req_ready[c]) begin
          valid_r <= 1'b0;
        end
        refused_r <= valid_r && !i_dn_req_ready[c];
      end
    end

    always_ff @(posedge i_clk) begin
      if (dn_st_take[c]) begin
        req_r.cls <= DN_DATA_WR;
        req_r.tag <= JOB_W'(make_tag(1'b1, IDX_FIELD_W'(o_st_idx)));
        req_r.line_addr <= i_wr_line_addr[o_st_idx];
        req_r.data <= st_data_r;
        req_r.strb <= st_strb_r;
      end else if (o_dn_take_old[c]) begin
        req_r.cls <= DN_DATA_RD;
        req_r.tag <= JOB_W'(make_wr_tag(1'b1, OLD_BIT'(old_dn_pick[c][WR_IDX_W-1:0])));
        req_r.line_addr <= i_wr_line_addr[old_dn_pick[c][WR_IDX_W-1:0]];
        req_r.data <= '0;
        req_r.strb <= '0;
      end else if (o_dn_take_rd[c]) begin
        req_r.cls <= DN_DATA_RD;
        req_r.tag <= JOB_W'(make_tag(1'b0, IDX_FIELD_W'(rd_dn_pick[c][RD_IDX_W-1:0])));
        req_r.line_addr <= i_rd_line_addr[rd_dn_pick[c][RD_IDX_W-1:0]];
        req_r.data <= '0;
        req_r.strb <= '0;
      end
    end

    assign dn_valid_r[c] = valid_r;
    assign dn_turn_wr_r[c] = turn_wr_r;
    assign dn_refused_r[c] = refused_r;
    assign dn_req_r[c] = req_r;
    assign o_rd_dn_idx[c] = rd_dn_pick[c][RD_IDX_W-1:0];
    assign o_old_dn_idx[c] = old_dn_pick[c][WR_IDX_W-1:0];
  end

  assign o_st_dn_take = |dn_st_take;
  assign o_dn_req_valid = dn_valid_r;
  assign o_dn_req = dn_req_r;

  assign o_rd_gh_idx = rd_gh_pick[RD_IDX_W-1:0];
  assign o_old_gh_idx = old_gh_pick[WR_IDX_W-1:0];
  assign o_stage_idx = wr_stage_pick[WR_IDX_W-1:0];

`ifndef SYNTHESIS
  a_gh_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gh_req_valid && !i_gh_req_ready |=> o_gh_req_valid && $stable(
      o_gh_req
  ));
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel_checks
    a_dn_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_dn_req_valid[c] && !i_dn_req_ready[c] |=> o_dn_req_valid[c] && $stable(
        o_dn_req[c]
    ));
  end

  // One channel sends everything on port 0
  a_one_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_two |-> !o_dn_req_valid[1] && !o_st_unstage);

  // A write is handed back only while its channel refuses, and before it left
  a_unstage_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_st_unstage |-> dn_valid_r[st_chan_r] && !i_dn_req_ready[st_chan_r] && !o_st_dn_take);
`endif

endmodule
