// Valid/ready channel rules

module tb_handshake_check #(
    parameter string NAME = "channel",
    parameter int unsigned WIDTH = 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic             i_ready,
    input logic [WIDTH-1:0] i_payload
);

  localparam int unsigned REPORT_LIMIT = 10;

  int unsigned failures = 0;

  // Valid holds with its payload until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> i_valid)
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%s: valid dropped before ready", NAME);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> $stable(
      i_payload
  ))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%s: payload changed while waiting", NAME);
  end

  // Known handshake after reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%s: valid or ready unknown", NAME);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_payload))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%s: payload unknown while valid", NAME);
  end

  // No transfer once the reset has taken effect
  assert property (@(posedge i_clk) !i_rst_n && $past(!i_rst_n) |-> !(i_valid && i_ready))
  else begin
    failures++;
    if (failures <= REPORT_LIMIT) $error("%s: transfer taken in reset", NAME);
  end

endmodule
