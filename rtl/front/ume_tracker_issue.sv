// Tracker request issue

module ume_tracker_issue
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

    // Entries that want a request, and their age
    input logic [ READ_ENTRIES-1:0]                    i_rd_want,
    input logic [WRITE_ENTRIES-1:0]                    i_wr_want,
    input logic [WRITE_ENTRIES-1:0]                    i_wr_old_want,
    input logic [ READ_ENTRIES-1:0][ READ_ENTRIES-1:0] i_rd_older,
    input logic [WRITE_ENTRIES-1:0][WRITE_ENTRIES-1:0] i_wr_older,

    // Entry picked this cycle
    output logic                o_take_rd,
    output logic                o_take_wr,
    output logic                o_wr_old,
    output logic [RD_IDX_W-1:0] o_rd_idx,
    output logic [WR_IDX_W-1:0] o_wr_idx,

    // Entry picked last cycle, loaded into the request register
    output logic                   o_load,
    output logic                   o_pick_write,
    output logic                   o_pick_old,
    output logic [IDX_FIELD_W-1:0] o_pick_idx,

    // Request register
    output logic o_req_valid,
    input  logic i_req_ready
);

  logic rd_pick_valid;
  logic wr_pick_valid;
  logic req_valid_r;
  logic req_free;
  logic turn_wr_r;
  logic pick_valid_r;
  logic pick_write_r;
  logic pick_old_r;
  logic [IDX_FIELD_W-1:0] pick_idx_r;
  logic pick_free;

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

  // Alternate between reads and writes when both wait
  assign req_free = !req_valid_r || i_req_ready;
  assign o_load = pick_valid_r && req_free;
  assign pick_free = !pick_valid_r || o_load;
  assign o_take_wr = pick_free && wr_pick_valid && (turn_wr_r || !rd_pick_valid);
  assign o_take_rd = pick_free && rd_pick_valid && !o_take_wr;
  assign o_wr_old = i_wr_old_want[o_wr_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      req_valid_r <= 1'b0;
      turn_wr_r <= 1'b0;
    end else begin
      if (o_take_rd || o_take_wr) begin
        pick_valid_r <= 1'b1;
        turn_wr_r <= o_take_rd;
      end else if (o_load) begin
        pick_valid_r <= 1'b0;
      end
      if (o_load) begin
        req_valid_r <= 1'b1;
      end else if (i_req_ready) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  // Hold the picked entry
  always_ff @(posedge i_clk) begin
    if (o_take_wr) begin
      pick_write_r <= 1'b1;
      pick_old_r   <= o_wr_old;
      pick_idx_r   <= IDX_FIELD_W'(o_wr_idx);
    end else if (o_take_rd) begin
      pick_write_r <= 1'b0;
      pick_old_r   <= 1'b0;
      pick_idx_r   <= IDX_FIELD_W'(o_rd_idx);
    end
  end

  assign o_pick_write = pick_write_r;
  assign o_pick_old   = pick_old_r;
  assign o_pick_idx   = pick_idx_r;
  assign o_req_valid  = req_valid_r;

endmodule
