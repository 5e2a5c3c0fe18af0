// Clock gate for proofs

// Pass every edge. The solver takes one step per clock and cannot model the
// latch, so a proof reading this gate assumes the enable covers every change.
module ume_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  logic unused_enables;

  assign unused_enables = i_en ^ i_test_en;
  assign o_gclk = i_clk;

endmodule
