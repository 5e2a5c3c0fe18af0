// Two-entry result buffer

module ume_crypto_out_buf #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = 2;

  logic [WIDTH-1:0] entry_r[DEPTH];
  logic wr_ptr_r;
  logic rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic pop;

  assign pop = o_valid && i_ready;

  // Track pointers and fill level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= !wr_ptr_r;
      end
      if (pop) begin
        rd_ptr_r <= !rd_ptr_r;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  // Store entries
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_data  = entry_r[rd_ptr_r];

  // Check fill level
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

endmodule
