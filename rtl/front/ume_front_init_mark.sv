// Initialization marks of one address channel

module ume_front_init_mark
  import ume_pkg::*;
  import ume_front_pkg::*;
#(
    parameter bit LATCH_EARLY = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Initialization command
    input logic                        i_init_begin,
    input logic                        i_init_accepted,
    input logic                        i_init_refusing,
    input logic                        i_init_first,
    input logic      [   REGION_W-1:0] i_region_lo,
    input logic      [   REGION_W-1:0] i_region_hi,
    input page_idx_t                   i_init_page,
    input logic      [WIN_PAGES_W-1:0] i_init_pages,

    // Bursts of the channel
    input logic                                         i_load,
    input logic      [PAGE_ADDR_W-1:0]                  i_slice_page,
    input logic                                         i_push,
    input logic                                         i_pop,
    input logic      [            1:0]                  i_count,
    input logic      [            1:0][PAGE_ADDR_W-1:0] i_queue_page,
    input logic      [PAGE_ADDR_W-1:0]                  i_split_addr,
    input page_idx_t                                    i_split_page,

    // Marks
    output logic       o_slice_deciding,
    output logic       o_slice_early,
    output logic       o_slice_refused,
    output logic       o_queue_early,
    output logic [1:0] o_queue_refused,
    output logic       o_split_early,
    output logic       o_split_refused,
    output logic       o_split_in_region
);

  init_mark_t slice_mark_r;
  init_mark_t queue_mark_r[2];
  init_mark_t split_mark_r;
  init_mark_t slice_aged;
  init_mark_t queue_aged[2];
  init_mark_t split_aged;
  logic slice_busy_r;
  logic slice_at_start_r;
  logic slice_decided_r;
  logic slice_refused;
  logic slice_in_region;
  logic slice_latch;
  logic [1:0] queue_latch;
  logic split_latch;
  logic in_region_r;

  // Decide the refusal of a burst once, from its slice, a cycle after it is
  // accepted. The region bounds lag the command's region by one cycle, so a
  // burst accepted in the start cycle waits one more cycle in its slice, for
  // the check and the new bounds. The decision is kept from then on, because
  // the region can move once the command has ended.
  assign slice_in_region = in_region(i_slice_page, i_region_lo, i_region_hi);
  assign slice_refused = slice_decided_r ? slice_mark_r.refused : (slice_busy_r && slice_in_region);
  assign o_slice_deciding = slice_at_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_busy_r <= 1'b0;
      slice_at_start_r <= 1'b0;
      slice_decided_r <= 1'b0;
    end else if (i_load) begin
      slice_busy_r <= i_init_refusing || i_init_begin;
      slice_at_start_r <= i_init_begin;
      slice_decided_r <= 1'b0;
    end else if (slice_at_start_r) begin
      slice_busy_r <= slice_busy_r && i_init_accepted;
      slice_at_start_r <= 1'b0;
    end else begin
      slice_decided_r <= 1'b1;
    end
  end

  // Refuse the early bursts of the region that still wait here in the first
  // cycle of the command, which is when the tracker decides which of its
  // writes may still pass. Their lines have no write data yet, so the
  // refusal is kept however late they reach the tracker.
  always_comb begin
    slice_latch = LATCH_EARLY && i_init_first && slice_mark_r.early && slice_in_region;
    for (int q = 0; q < 2; q++) begin
      queue_latch[q] = LATCH_EARLY && i_init_first && queue_mark_r[q].early &&
          in_region(i_queue_page[q], i_region_lo, i_region_hi);
    end
    split_latch = LATCH_EARLY && i_init_first && split_mark_r.early &&
        in_region(i_split_addr, i_region_lo, i_region_hi);
  end

  // Age the marks of the waiting bursts
  always_comb begin
    slice_aged = age_mark(slice_mark_r, i_init_begin, i_init_accepted);
    slice_aged.refused = (slice_refused && !slice_at_start_r) || slice_latch;
    for (int q = 0; q < 2; q++) begin
      queue_aged[q] = age_mark(queue_mark_r[q], i_init_begin, i_init_accepted);
      queue_aged[q].refused = queue_aged[q].refused || queue_latch[q];
    end
    split_aged = age_mark(split_mark_r, i_init_begin, i_init_accepted);
    split_aged.refused = split_aged.refused || split_latch;
  end

  // Move each mark with its burst. A burst accepted in the cycle of a start
  // or later is not early, because STATUS.INIT_BUSY is already set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_mark_r <= '0;
      queue_mark_r <= '{default: '0};
      split_mark_r <= '0;
    end else begin
      slice_mark_r <= i_load ? '0 : slice_aged;

      queue_mark_r <= queue_aged;
      if (i_pop) begin
        queue_mark_r[0] <= queue_aged[1];
      end
      if (i_push) begin
        queue_mark_r[1'(i_count-2'(i_pop))] <= slice_aged;
      end

      split_mark_r <= i_pop ? queue_aged[0] : split_aged;
    end
  end

  // Flag a split register inside the region, for early requests that reach
  // it after the drain. A loaded burst is compared by page address against
  // the registered bounds, so that it does not wait for its page index.
  always_ff @(posedge i_clk) begin
    if (i_pop) begin
      in_region_r <= in_region(i_queue_page[0], i_region_lo, i_region_hi);
    end else begin
      in_region_r <= init_hit(i_split_page, 1'b1, i_init_page, i_init_pages);
    end
  end

  assign o_slice_early = slice_mark_r.early;
  assign o_slice_refused = slice_mark_r.refused;
  assign o_queue_early = ((i_count > 2'd0) && queue_mark_r[0].early) ||
      ((i_count > 2'd1) && queue_mark_r[1].early);
  assign o_queue_refused = {queue_mark_r[1].refused, queue_mark_r[0].refused};
  assign o_split_early = split_mark_r.early;
  assign o_split_refused = split_mark_r.refused;
  assign o_split_in_region = in_region_r;

`ifndef SYNTHESIS
  a_no_push_while_deciding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slice_at_start_r |-> !i_push);
  a_decision_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slice_decided_r && slice_mark_r.refused && !i_load |=> slice_mark_r.refused);
  a_decision_rises_at_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slice_decided_r && !slice_mark_r.refused && !i_load && !slice_latch |=> !slice_mark_r.refused);
  a_split_refusal_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      split_mark_r.refused && !i_pop |=> split_mark_r.refused);
  a_queue_refusal_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_mark_r[0].refused && (i_count != 2'd0) && !i_pop |=> queue_mark_r[0].refused);
  a_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_begin |-> !i_init_refusing);
`endif

endmodule
