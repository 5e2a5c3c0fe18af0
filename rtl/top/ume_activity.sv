// Engine activity for QACTIVE

module ume_activity
  import ume_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 256,
    localparam int unsigned COUNT_W = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests presented and work in progress
    input logic i_port_valid,
    input logic i_busy,

    // Downstream handshakes of each port
    input logic [CHANNELS-1:0] i_m_ar_fire,
    input logic [CHANNELS-1:0] i_m_r_last_fire,
    input logic [CHANNELS-1:0] i_m_aw_fire,
    input logic [CHANNELS-1:0] i_m_b_fire,

    output logic o_active
);

  logic [CHANNELS-1:0][COUNT_W-1:0] reads_r;
  logic [CHANNELS-1:0][COUNT_W-1:0] writes_r;
  logic idle;

  // Count downstream transactions in flight on each port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r  <= '0;
      writes_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (i_m_ar_fire[c] && !i_m_r_last_fire[c]) begin
          reads_r[c] <= reads_r[c] + 1'b1;
        end else if (!i_m_ar_fire[c] && i_m_r_last_fire[c]) begin
          reads_r[c] <= reads_r[c] - 1'b1;
        end
        if (i_m_aw_fire[c] && !i_m_b_fire[c]) begin
          writes_r[c] <= writes_r[c] + 1'b1;
        end else if (!i_m_aw_fire[c] && i_m_b_fire[c]) begin
          writes_r[c] <= writes_r[c] - 1'b1;
        end
      end
    end
  end

  assign idle = !i_port_valid && !i_busy && (reads_r == '0) && (writes_r == '0);

  // Register the opposite of idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_active <= 1'b0;
    end else begin
      o_active <= !idle;
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_port_checks
    a_read_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_m_r_last_fire[c] |-> reads_r[c] != '0);
    a_write_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_b_fire[c] |-> writes_r[c] != '0);
    a_read_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        reads_r[c] == COUNT_W'(MAX_OUTSTANDING) |-> !i_m_ar_fire[c] || i_m_r_last_fire[c]);
    a_write_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        writes_r[c] == COUNT_W'(MAX_OUTSTANDING) |-> !i_m_aw_fire[c] || i_m_b_fire[c]);
  end

endmodule
