// Flush sweep over cache sets

module ume_meta_flush_sweep #(
    parameter  int unsigned SETS  = 64,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Flush command
    input  logic i_live,
    input  logic i_flush_valid,
    output logic o_flush_ready,
    output logic o_flush_done,

    // Cache side
    input  logic             i_set_dirty,
    input  logic             i_evict_busy,
    input  logic             i_inst_idle,
    input  logic             i_wb_empty,
    output logic             o_evict,
    output logic [SET_W-1:0] o_set
);

  logic flush_active_r;
  logic flush_sweep_r;
  logic [SET_W-1:0] flush_set_r;
  logic flush_done_r;

  assign o_flush_ready = !flush_active_r && i_live;
  assign o_flush_done = flush_done_r;
  assign o_evict = flush_active_r && flush_sweep_r && i_set_dirty;
  assign o_set = flush_set_r;

  // Write back every dirty way of a set before moving on, then wait for the buffer to empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_active_r <= 1'b0;
      flush_sweep_r <= 1'b0;
      flush_set_r <= '0;
      flush_done_r <= 1'b0;
    end else begin
      flush_done_r <= 1'b0;
      if (i_flush_valid && o_flush_ready) begin
        flush_active_r <= 1'b1;
        flush_sweep_r <= 1'b1;
        flush_set_r <= '0;
      end else if (flush_active_r && flush_sweep_r) begin
        if (!i_set_dirty && !i_evict_busy) begin
          flush_set_r <= flush_set_r + 1'b1;
          if (flush_set_r == SET_W'(SETS - 1)) begin
            flush_sweep_r <= 1'b0;
          end
        end
      end else if (flush_active_r && i_wb_empty && i_inst_idle) begin
        flush_active_r <= 1'b0;
        flush_done_r   <= 1'b1;
      end
    end
  end

  // Sweep invariants
  property p_evict_in_sweep;
    @(posedge i_clk) disable iff (!i_rst_n) o_evict |-> (flush_active_r && flush_sweep_r);
  endproperty
  a_evict_in_sweep :
  assert property (p_evict_in_sweep);

  property p_no_accept_when_busy;
    @(posedge i_clk) disable iff (!i_rst_n) flush_active_r |-> !o_flush_ready;
  endproperty
  a_no_accept_when_busy :
  assert property (p_no_accept_when_busy);

endmodule
