// Initialization drain of earlier requests

module ume_init_drain
  import ume_pkg::*;
#(
    localparam int unsigned RD_IDX_W = $clog2(RD_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WR_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Region refusals start in this cycle
    input logic i_region_valid,

    // Tracker line entries, completed in any order. An early entry comes
    // from a request accepted before the command.
    input logic                i_rd_alloc,
    input logic                i_rd_alloc_early,
    input logic [RD_IDX_W-1:0] i_rd_alloc_idx,
    input logic                i_rd_done,
    input logic [RD_IDX_W-1:0] i_rd_done_idx,
    input logic                i_wr_alloc,
    input logic [WR_IDX_W-1:0] i_wr_alloc_idx,
    input logic                i_wr_done,
    input logic [WR_IDX_W-1:0] i_wr_done_idx,

    // Tracker entries of the region that the command waits for
    input logic [RD_ENTRIES-1:0] i_rd_wait,
    input logic [WR_ENTRIES-1:0] i_wr_wait,

    // Requests accepted before the command, still in the front end
    input logic i_front_early,

    // Re-encryption running or waiting to start
    input logic i_reenc_busy,

    output logic o_drained,
    output logic o_closed
);

  logic [RD_ENTRIES-1:0] rd_open_r;
  logic [RD_ENTRIES-1:0] rd_open_nxt;
  logic [WR_ENTRIES-1:0] wr_open_r;
  logic [WR_ENTRIES-1:0] wr_open_nxt;
  logic [RD_ENTRIES-1:0] rd_left_r;
  logic [WR_ENTRIES-1:0] wr_left_r;
  logic [RD_ENTRIES-1:0] rd_done_mask;
  logic [WR_ENTRIES-1:0] wr_done_mask;
  logic [RD_ENTRIES-1:0] rd_early_mask;
  logic [RD_ENTRIES-1:0] rd_early_r;
  logic region_r;
  logic snap_r;
  logic closed_r;

  // Decode completions and early reads
  always_comb begin
    rd_done_mask  = '0;
    wr_done_mask  = '0;
    rd_early_mask = '0;
    if (i_rd_done) begin
      rd_done_mask[i_rd_done_idx] = 1'b1;
    end
    if (i_wr_done) begin
      wr_done_mask[i_wr_done_idx] = 1'b1;
    end
    if (i_rd_alloc && i_rd_alloc_early) begin
      rd_early_mask[i_rd_alloc_idx] = 1'b1;
    end
  end

  // Mark open entries
  // An entry freed and taken again in one cycle stays open.
  always_comb begin
    rd_open_nxt = rd_open_r & ~rd_done_mask;
    wr_open_nxt = wr_open_r & ~wr_done_mask;
    if (i_rd_alloc) begin
      rd_open_nxt[i_rd_alloc_idx] = 1'b1;
    end
    if (i_wr_alloc) begin
      wr_open_nxt[i_wr_alloc_idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r <= '0;
      wr_open_r <= '0;
    end else begin
      rd_open_r <= rd_open_nxt;
      wr_open_r <= wr_open_nxt;
    end
  end

  // Snapshot the waiting entries in the second cycle of the region. The
  // tracker refuses writes of the region from that cycle on, and a write that
  // sent its increment in the first cycle shows up in the snapshot. Clear the
  // entries as they complete, in any order. Reads that early requests take
  // later join the snapshot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_r   <= 1'b0;
      snap_r     <= 1'b0;
      rd_early_r <= '0;
      rd_left_r  <= '0;
      wr_left_r  <= '0;
    end else begin
      region_r   <= i_region_valid;
      snap_r     <= i_region_valid && region_r;
      rd_early_r <= rd_early_mask;
      if (i_region_valid && region_r && !snap_r) begin
        rd_left_r <= (i_rd_wait & ~rd_done_mask) | rd_early_mask;
        wr_left_r <= i_wr_wait & ~wr_done_mask;
      end else begin
        rd_left_r <= (rd_left_r & ~rd_done_mask) | rd_early_mask;
        wr_left_r <= wr_left_r & ~wr_done_mask;
      end
    end
  end

  // Count a read taken in the last cycle as waiting, because the tracker
  // places it in the region one cycle after it arrives
  assign o_drained = i_region_valid && snap_r &&
      ((rd_left_r & (i_rd_wait | rd_early_r)) == '0) && ((wr_left_r & i_wr_wait) == '0) &&
      !i_front_early && !i_reenc_busy;

  // Close the drain once it has passed, so that later early requests are
  // refused instead of served
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= 1'b0;
    end else begin
      closed_r <= i_region_valid && (closed_r || o_drained);
    end
  end

  assign o_closed = closed_r;

  // Snapshot holds open entries only
  a_left_within_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((rd_left_r & ~rd_open_r) == '0) && ((wr_left_r & ~wr_open_r) == '0));

  // No early entry is taken in the cycle the drain passes
  a_no_early_at_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drained |-> !(i_rd_alloc && i_rd_alloc_early));

  // A completion names an open entry
  a_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((rd_done_mask & ~rd_open_r) == '0) && ((wr_done_mask & ~wr_open_r) == '0));

endmodule
