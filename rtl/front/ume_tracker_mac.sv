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

  logic rd_pick_valid;
  logic wr_pick_valid;
  mac_req_t mac_req_r;
  logic mac_valid_r;
  logic mac_free;
  logic mac_turn_wr_r;
  logic mac_pick_valid_r;
  logic mac_pick_write_r;
  logic mac_pick_old_r;
  logic [IDX_FIELD_W-1:0] mac_pick_idx_r;
  logic mac_load;
  logic mac_pick_free;

  // Pick an entry one cycle and read its fields the next, because the
  // age pick and the entry mux do not fit in one cycle together.
  // The entry is marked sent when picked, so it is not picked twice.
  ume_tracker_pick #(
      .ENTRIES(READ_ENTRIES)
  ) u_rd_pick (
      .i_want (i_rd_want),
      .i_older(i_rd_older),
      .o_valid(rd_pick_valid),
      .o_idx  (o_rd_idx)
  );

  ume_tracker_pick #(
      .ENTRIES(WRITE_ENTRIES)
  ) u_wr_pick (
      .i_want (i_wr_want | i_wr_old_want),
      .i_older(i_wr_older),
      .o_valid(wr_pick_valid),
      .o_idx  (o_wr_idx)
  );

  assign mac_free = !mac_valid_r || i_mac_req_ready;
  assign mac_load = mac_pick_valid_r && mac_free;
  assign mac_pick_free = !mac_pick_valid_r || mac_load;
  assign o_take_wr = mac_pick_free && wr_pick_valid && (mac_turn_wr_r || !rd_pick_valid);
  assign o_take_rd = mac_pick_free && rd_pick_valid && !o_take_wr;
  assign o_take_old = o_take_wr && i_wr_old_want[o_wr_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_pick_valid_r <= 1'b0;
      mac_valid_r <= 1'b0;
      mac_turn_wr_r <= 1'b0;
    end else begin
      if (o_take_rd || o_take_wr) begin
        mac_pick_valid_r <= 1'b1;
        mac_turn_wr_r <= o_take_rd;
      end else if (mac_load) begin
        mac_pick_valid_r <= 1'b0;
      end
      if (mac_load) begin
        mac_valid_r <= 1'b1;
      end else if (i_mac_req_ready) begin
        mac_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_take_wr) begin
      mac_pick_write_r <= 1'b1;
      mac_pick_old_r <= o_take_old;
      mac_pick_idx_r <= IDX_FIELD_W'(o_wr_idx);
    end else if (o_take_rd) begin
      mac_pick_write_r <= 1'b0;
      mac_pick_old_r <= 1'b0;
      mac_pick_idx_r <= IDX_FIELD_W'(o_rd_idx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mac_load) begin
      mac_req_r.tag <= make_tag(mac_pick_write_r, mac_pick_idx_r);
      mac_req_r.write <= mac_pick_write_r && !mac_pick_old_r;
      if (mac_pick_write_r && mac_pick_old_r) begin
        mac_req_r.tag  <= make_wr_tag(1'b1, OLD_BIT'(mac_pick_idx_r));
        mac_req_r.line <= {
          i_wr_page[WR_IDX_W'(mac_pick_idx_r)], i_wr_line[WR_IDX_W'(mac_pick_idx_r)]
        };
        mac_req_r.mac <= '0;
      end else if (mac_pick_write_r) begin
        mac_req_r.line <= {
          i_wr_page[WR_IDX_W'(mac_pick_idx_r)], i_wr_line[WR_IDX_W'(mac_pick_idx_r)]
        };
        mac_req_r.mac <= i_wr_tag[WR_IDX_W'(mac_pick_idx_r)];
      end else begin
        mac_req_r.line <= {
          i_rd_page[RD_IDX_W'(mac_pick_idx_r)], i_rd_line[RD_IDX_W'(mac_pick_idx_r)]
        };
        mac_req_r.mac <= '0;
      end
    end
    mac_req_r.src <= MAC_SRC_TRACKER;
  end

  assign o_mac_req_valid = mac_valid_r;
  assign o_mac_req = mac_req_r;

  // Writes get no answer, their request being taken is enough
  assign o_write_taken = mac_valid_r && i_mac_req_ready && mac_req_r.write;
  assign o_write_taken_idx = WR_IDX_W'(mac_req_r.tag);

`ifndef SYNTHESIS
  a_mac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_req_valid && !i_mac_req_ready |=> o_mac_req_valid && $stable(
      o_mac_req
  ));
`endif

endmodule
