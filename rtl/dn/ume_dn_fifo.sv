// Downstream flop FIFO

module ume_dn_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 2,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic             o_full,
    output logic [WIDTH-1:0] o_data
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and fill count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (i_pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      if (i_push && !i_pop) begin
        count_r <= count_r + 1'b1;
      end else if (i_pop && !i_push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // Storage
  // The tail slot may be loaded without a push, because only a push moves the
  // write pointer. This keeps a late push off the wide data enables.
  always_ff @(posedge i_clk) begin
    if (i_load && (!o_full || i_pop)) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_valid = (count_r != '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_data  = mem_r[rd_ptr_r];

  // Overflow and underflow
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_push_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_load);

endmodule
