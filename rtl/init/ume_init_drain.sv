// Initialization drain of earlier requests

module ume_init_drain
  import ume_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(RD_ENTRIES + WR_ENTRIES + 1) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Region refusals start in this cycle
    input logic i_region_valid,

    // Tracker line entries, completed in allocation order per channel
    input logic i_rd_alloc,
    input logic i_rd_done,
    input logic i_wr_alloc,
    input logic i_wr_done,

    // Re-encryption running or waiting to start
    input logic i_reenc_busy,

    output logic o_drained
);

  logic [COUNT_W-1:0] rd_open_r;
  logic [COUNT_W-1:0] wr_open_r;
  logic [COUNT_W-1:0] rd_left_r;
  logic [COUNT_W-1:0] wr_left_r;
  logic region_r;

  // Count entries in the tracker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r <= '0;
      wr_open_r <= '0;
    end else begin
      rd_open_r <= rd_open_r + COUNT_W'(i_rd_alloc) - COUNT_W'(i_rd_done);
      wr_open_r <= wr_open_r + COUNT_W'(i_wr_alloc) - COUNT_W'(i_wr_done);
    end
  end

  // Snapshot the entries allocated before the region, then count them out.
  // Completions leave in allocation order, so the first ones out are theirs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_r  <= 1'b0;
      rd_left_r <= '0;
      wr_left_r <= '0;
    end else begin
      region_r <= i_region_valid;
      if (i_region_valid && !region_r) begin
        rd_left_r <= rd_open_r - COUNT_W'(i_rd_done);
        wr_left_r <= wr_open_r - COUNT_W'(i_wr_done);
      end else begin
        if (i_rd_done && (rd_left_r != '0)) begin
          rd_left_r <= rd_left_r - 1'b1;
        end
        if (i_wr_done && (wr_left_r != '0)) begin
          wr_left_r <= wr_left_r - 1'b1;
        end
      end
    end
  end

  assign o_drained = i_region_valid && region_r && (rd_left_r == '0) && (wr_left_r == '0) &&
      !i_reenc_busy;

  // Snapshot never exceeds what is open
  a_left_within_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_left_r <= rd_open_r) && (wr_left_r <= wr_open_r));

endmodule
