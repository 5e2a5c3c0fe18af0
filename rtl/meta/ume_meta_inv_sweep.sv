// Invalidate sweep over cache sets

module ume_meta_inv_sweep
  import ume_pkg::*;
#(
    parameter int unsigned SETS = 64,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Range command
    input  logic                   i_live,
    input  logic                   i_inv_valid,
    output logic                   o_inv_ready,
    input  page_idx_t              i_inv_first_page,
    input  logic [WIN_PAGES_W-1:0] i_inv_pages,
    output logic                   o_inv_done,

    // Cache side
    input  logic                   i_stall,
    input  logic                   i_wb_empty,
    output logic                   o_step,
    output logic [      SET_W-1:0] o_set,
    output page_idx_t              o_first,
    output logic [WIN_PAGES_W-1:0] o_end,
    output logic                   o_hit_valid,
    output logic [      SET_W-1:0] o_hit_set
);

  logic active_r;
  logic sweep_r;
  logic [SET_W-1:0] set_r;
  logic done_r;
  logic hit_valid_r;
  logic [SET_W-1:0] hit_set_r;
  page_idx_t first_r;
  logic [WIN_PAGES_W-1:0] end_r;

  assign o_inv_ready = !active_r && i_live;
  assign o_inv_done = done_r;
  assign o_step = active_r && sweep_r && !i_stall;

  // Walk every set once, then wait for the write-backs to drain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      sweep_r <= 1'b0;
      set_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_inv_valid && o_inv_ready) begin
        active_r <= 1'b1;
        sweep_r <= 1'b1;
        set_r <= '0;
      end else if (o_step) begin
        set_r <= set_r + 1'b1;
        if (set_r == SET_W'(SETS - 1)) begin
          sweep_r <= 1'b0;
        end
      end else if (active_r && !sweep_r && !hit_valid_r && i_wb_empty) begin
        active_r <= 1'b0;
        done_r   <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_inv_valid && o_inv_ready) begin
      first_r <= i_inv_first_page;
      end_r   <= WIN_PAGES_W'(i_inv_first_page) + i_inv_pages;
    end
  end

  // Mark the set whose ways are dropped in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_valid_r <= 1'b0;
    end else begin
      hit_valid_r <= o_step;
    end
  end

  always_ff @(posedge i_clk) begin
    hit_set_r <= set_r;
  end

  assign o_set = set_r;
  assign o_first = first_r;
  assign o_end = end_r;
  assign o_hit_valid = hit_valid_r;
  assign o_hit_set = hit_set_r;

  // Sweep invariants
  property p_step_in_sweep;
    @(posedge i_clk) disable iff (!i_rst_n) o_step |-> (active_r && sweep_r);
  endproperty
  a_step_in_sweep :
  assert property (p_step_in_sweep);

  property p_no_accept_when_busy;
    @(posedge i_clk) disable iff (!i_rst_n) active_r |-> !o_inv_ready;
  endproperty
  a_no_accept_when_busy :
  assert property (p_no_accept_when_busy);

endmodule
