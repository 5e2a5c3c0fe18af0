// Two-entry request queue

module ume_meta_queue #(
    parameter int unsigned WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,

    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  logic [1:0][WIDTH-1:0] data_r;
  logic [1:0] count_r;

  assign o_full  = (count_r == 2'd2);
  assign o_valid = (count_r != 2'd0);
  assign o_data  = data_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 2'(i_push) - 2'(i_pop);
    end
  end

  // Shift on pop, write behind the last entry
  always_ff @(posedge i_clk) begin
    if (i_pop) begin
      data_r[0] <= data_r[1];
    end
    if (i_push) begin
      if (count_r == 2'd0 || (count_r == 2'd1 && i_pop)) begin
        data_r[0] <= i_data;
      end else begin
        data_r[1] <= i_data;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("queue: push while full");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("queue: pop while empty");

endmodule
