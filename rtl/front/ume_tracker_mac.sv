// Tracker MAC cache requests

module ume_tracker_mac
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

    // Entries that want a tag read or write, and their age
    input logic [ READ_ENTRIES-1:0]                     i_rd_want,
    input logic [WRITE_ENTRIES-1:0]                     i_wr_want,
    input logic [WRITE_ENTRIES-1:0]                     i_wr_old_want,
    input logic [ READ_ENTRIES-1:0][ READ_ENTRIES-1:0] i_rd_older,
    input logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] i_wr_older,

    // Entry fields
    input page_idx_t [ READ_ENTRIES-1:0]                     i_rd_page,
    input logic      [ READ_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] i_rd_line,
    input page_idx_t [WRITE_ENTRIES-1:0]                     i_wr_page,
    input logic      [WRITE_ENTRIES-1:0][LINE_IN_PAGE_W-1:0] i_wr_line,
    input mac_t      [WRITE_ENTRIES-1:0]                     i_wr_tag,

    // Entry picked this cycle, and a tag write taken by the cache
    output logic                o_take_rd,
    output logic                o_take_wr,
    output logic                o_take_old,
    output logic [RD_IDX_W-1:0] o_rd_idx,
    output logic [WR_IDX_W-1:0] o_wr_idx,
    output logic                o_write_taken,
    output logic [WR_IDX_W-1:0] o_write_taken_idx,

    // MAC cache
    output logic     o_mac_req_valid,
    input  logic     i_mac_req_ready,
    output mac_req_t o_mac_req
);

  mac_req_t mac_req_r;
  logic mac_valid;
  logic mac_pick_write;
  logic mac_pick_old;
  logic [IDX_FIELD_W-1:0] mac_pick_idx;
  logic mac_load;
  logic wr_old;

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
      .o_load       (mac_load),
      .o_pick_write (mac_pick_write),
      .o_pick_old   (mac_pick_old),
      .o_pick_idx   (mac_pick_idx),
      .o_req_valid  (mac_valid),
      .i_req_ready  (i_mac_req_ready)
  );

  assign o_take_old = o_take_wr && wr_old;

  always_ff @(posedge i_clk) begin
    if (mac_load) begin
      mac_req_r.tag <= make_tag(mac_pick_write, mac_pick_idx);
      mac_req_r.write <= mac_pick_write && !mac_pick_old;
      if (mac_pick_write && mac_pick_old) begin
        mac_req_r.tag  <= make_wr_tag(1'b1, OLD_BIT'(mac_pick_idx));
        mac_req_r.line <= {
          i_wr_page[WR_IDX_W'(mac_pick_idx)], i_wr_line[WR_IDX_W'(mac_pick_idx)]
        };
        mac_req_r.mac <= '0;
      end else if (mac_pick_write) begin
        mac_req_r.line <= {
          i_wr_page[WR_IDX_W'(mac_pick_idx)], i_wr_line[WR_IDX_W'(mac_pick_idx)]
        };
        mac_req_r.mac <= i_wr_tag[WR_IDX_W'(mac_pick_idx)];
      end else begin
        mac_req_r.line <= {
          i_rd_page[RD_IDX_W'(mac_pick_idx)], i_rd_line[RD_IDX_W'(mac_pick_idx)]
        };
        mac_req_r.mac <= '0;
      end
    end
    mac_req_r.src <= MAC_SRC_TRACKER;
  end

  assign o_mac_req_valid = mac_valid;
  assign o_mac_req = mac_req_r;

  // Writes get no answer, their request being taken is enough
  assign o_write_taken = mac_valid && i_mac_req_ready && mac_req_r.write;
  assign o_write_taken_idx = WR_IDX_W'(mac_req_r.tag);

`ifndef SYNTHESIS
  a_mac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_req_valid && !i_mac_req_ready |=> o_mac_req_valid && $stable(
      o_mac_req
  ));
`endif

endmodule
