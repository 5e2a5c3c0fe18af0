// Tracker pad and tag-mask requests

module ume_tracker_pads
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

    // Entries that want pads, and their age
    input logic [ READ_ENTRIES-1:0]                     i_rd_want,
    input logic [WRITE_ENTRIES-1:0]                     i_wr_want,
    input logic [WRITE_ENTRIES-1:0]                     i_wr_old_want,
    input logic [ READ_ENTRIES-1:0][ READ_ENTRIES-1:0] i_rd_older,
    input logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] i_wr_older,

    // Entry fields that make the IV
    input key_id_t    [ READ_ENTRIES-1:0] i_rd_key,
    input line_addr_t [ READ_ENTRIES-1:0] i_rd_line_addr,
    input major_t     [ READ_ENTRIES-1:0] i_rd_major,
    input minor_t     [ READ_ENTRIES-1:0] i_rd_minor,
    input key_id_t    [WRITE_ENTRIES-1:0] i_wr_key,
    input line_addr_t [WRITE_ENTRIES-1:0] i_wr_line_addr,
    input major_t     [WRITE_ENTRIES-1:0] i_wr_major,
    input minor_t     [WRITE_ENTRIES-1:0] i_wr_minor,
    input major_t     [WRITE_ENTRIES-1:0] i_wr_old_major,
    input minor_t     [WRITE_ENTRIES-1:0] i_wr_old_minor,

    // Entry picked this cycle
    output logic                o_take_rd,
    output logic                o_take_wr,
    output logic                o_take_old,
    output logic [RD_IDX_W-1:0] o_rd_idx,
    output logic [WR_IDX_W-1:0] o_wr_idx,

    // AES pool
    output logic                     o_aes_req_valid,
    input  logic                     i_aes_req_ready,
    output aes_req_t                 o_aes_req,
    input  logic     [AES_LANES-1:0] i_aes_rsp_valid,
    output logic     [AES_LANES-1:0] o_aes_rsp_ready,
    input  aes_rsp_t [AES_LANES-1:0] i_aes_rsp,
    output logic     [AES_LANES-1:0] o_aes_fire,

    // Pad buffer writes, one per bank
    output logic [BLOCKS_PER_LINE-1:0]               o_rpad_we,
    output logic [BLOCKS_PER_LINE-1:0][RD_IDX_W-1:0] o_rpad_widx,
    output logic [BLOCKS_PER_LINE-1:0][ BLOCK_W-1:0] o_rpad_wdata,
    output logic [BLOCKS_PER_LINE-1:0]               o_wpad_we,
    output logic [BLOCKS_PER_LINE-1:0][WR_IDX_W-1:0] o_wpad_widx,
    output logic [BLOCKS_PER_LINE-1:0][ BLOCK_W-1:0] o_wpad_wdata,
    output logic [BLOCKS_PER_LINE-1:0]               o_opad_we,
    output logic [BLOCKS_PER_LINE-1:0][WR_IDX_W-1:0] o_opad_widx,
    output logic [BLOCKS_PER_LINE-1:0][ BLOCK_W-1:0] o_opad_wdata
);

  localparam int unsigned AES_BITS = BLOCKS_PER_LINE + 1;
  localparam logic [AES_BITS-1:0] AES_ALL = '1;

  logic aes_valid;
  aes_req_t aes_req_r;
  logic aes_pick_write;
  logic aes_pick_old;
  logic [IDX_FIELD_W-1:0] aes_pick_idx;
  logic aes_load;
  logic wr_old;

  // Pick in one cycle and build the request in the next, as for MAC requests
  ume_tracker_issue #(
      .READ_ENTRIES (READ_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_want    (i_rd_want),
      .i_wr_want    (i_wr_want),
      .i_wr_old_want(i_wr_old_want),
      .i_rd_older   (i_rd_older),
      .i_wr_older   (i_wr_older),
      .o_take_rd    (o_take_rd),
      .o_take_wr    (o_take_wr),
      .o_wr_old     (wr_old),
      .o_rd_idx     (o_rd_idx),
      .o_wr_idx     (o_wr_idx),
      .o_load       (aes_load),
      .o_pick_write (aes_pick_write),
      .o_pick_old   (aes_pick_old),
      .o_pick_idx   (aes_pick_idx),
      .o_req_valid  (aes_valid),
      .i_req_ready  (i_aes_req_ready)
  );

  // The old counter's blocks go first, because the check waits for them
  assign o_take_old = wr_old;

  always_ff @(posedge i_clk) begin
    if (aes_load) begin
      aes_req_r.job <= JOB_W'(make_tag(aes_pick_write, aes_pick_idx));
      if (aes_pick_write && aes_pick_old) begin
        aes_req_r.job <= JOB_W'(make_wr_tag(1'b1, OLD_BIT'(aes_pick_idx)));
        aes_req_r.key <= '{tree: 1'b0, slot: i_wr_key[WR_IDX_W'(aes_pick_idx)]};
        aes_req_r.data <= {
          i_wr_line_addr[WR_IDX_W'(aes_pick_idx)],
          i_wr_old_major[WR_IDX_W'(aes_pick_idx)],
          i_wr_old_minor[WR_IDX_W'(aes_pick_idx)],
          32'd0
        };
      end else if (aes_pick_write) begin
        aes_req_r.key <= '{tree: 1'b0, slot: i_wr_key[WR_IDX_W'(aes_pick_idx)]};
        aes_req_r.data <= {
          i_wr_line_addr[WR_IDX_W'(aes_pick_idx)],
          i_wr_major[WR_IDX_W'(aes_pick_idx)],
          i_wr_minor[WR_IDX_W'(aes_pick_idx)],
          32'd0
        };
      end else begin
        aes_req_r.key <= '{tree: 1'b0, slot: i_rd_key[RD_IDX_W'(aes_pick_idx)]};
        aes_req_r.data <= {
          i_rd_line_addr[RD_IDX_W'(aes_pick_idx)],
          i_rd_major[RD_IDX_W'(aes_pick_idx)],
          i_rd_minor[RD_IDX_W'(aes_pick_idx)],
          32'd0
        };
      end
    end
    aes_req_r.raw  <= 1'b0;
    aes_req_r.mask <= AES_ALL;
  end

  assign o_aes_req_valid = aes_valid;
  assign o_aes_req = aes_req_r;

  // One pad write per bank and cycle: a lane that would hit a bank already
  // written by a lower lane in the same cycle is held for a cycle. Old and
  // new pads of a write sit in separate buffers.
  always_comb begin
    for (int l = 0; l < AES_LANES; l++) begin
      o_aes_rsp_ready[l] = 1'b1;
      for (int k = 0; k < l; k++) begin
        if (i_aes_rsp_valid[k] && (i_aes_rsp[k].counter == i_aes_rsp[l].counter) &&
            (i_aes_rsp[l].counter != 3'd1) &&
            (i_aes_rsp[k].job[TRK_TAG_W-1] == i_aes_rsp[l].job[TRK_TAG_W-1]) &&
            (!i_aes_rsp[l].job[TRK_TAG_W-1] ||
             (i_aes_rsp[k].job[OLD_BIT] == i_aes_rsp[l].job[OLD_BIT]))) begin
          o_aes_rsp_ready[l] = 1'b0;
        end
      end
      o_aes_fire[l] = i_aes_rsp_valid[l] && o_aes_rsp_ready[l];
    end
  end

  always_comb begin
    o_rpad_we = '0;
    o_rpad_widx = '0;
    o_rpad_wdata = '0;
    o_wpad_we = '0;
    o_wpad_widx = '0;
    o_wpad_wdata = '0;
    o_opad_we = '0;
    o_opad_widx = '0;
    o_opad_wdata = '0;
    for (int l = 0; l < AES_LANES; l++) begin
      for (int j = 0; j < BLOCKS_PER_LINE; j++) begin
        if (o_aes_fire[l] && (i_aes_rsp[l].counter == 3'(j + 2))) begin
          if (i_aes_rsp[l].job[TRK_TAG_W-1] && i_aes_rsp[l].job[OLD_BIT]) begin
            o_opad_we[j] = 1'b1;
            o_opad_widx[j] = WR_IDX_W'(i_aes_rsp[l].job);
            o_opad_wdata[j] = block_to_lanes(i_aes_rsp[l].result);
          end else if (i_aes_rsp[l].job[TRK_TAG_W-1]) begin
            o_wpad_we[j] = 1'b1;
            o_wpad_widx[j] = WR_IDX_W'(i_aes_rsp[l].job);
            o_wpad_wdata[j] = block_to_lanes(i_aes_rsp[l].result);
          end else begin
            o_rpad_we[j] = 1'b1;
            o_rpad_widx[j] = RD_IDX_W'(i_aes_rsp[l].job);
            o_rpad_wdata[j] = block_to_lanes(i_aes_rsp[l].result);
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_aes_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aes_req_valid && !i_aes_req_ready |=> o_aes_req_valid && $stable(
      o_aes_req
  ));
`endif

endmodule
