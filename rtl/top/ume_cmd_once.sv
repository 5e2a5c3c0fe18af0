// One-shot command handshake

module ume_cmd_once (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_req,
    output logic o_valid,
    input  logic i_ready
);

  logic sent_r;

  // Send once per request, then wait for the request to fall
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= 1'b0;
    end else if (!i_req) begin
      sent_r <= 1'b0;
    end else if (o_valid && i_ready) begin
      sent_r <= 1'b1;
    end
  end

  assign o_valid = i_req && !sent_r;

  a_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && i_ready |=> !o_valid);

endmodule
