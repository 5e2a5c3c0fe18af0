// Engine activity for QACTIVE

module ume_activity #(
    parameter int unsigned MAX_OUTSTANDING = 256,
    localparam int unsigned COUNT_W = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests presented and work in progress
    input logic i_port_valid,
    input logic i_busy,

    // Downstream handshakes
    input logic i_m_ar_fire,
    input logic i_m_r_last_fire,
    input logic i_m_aw_fire,
    input logic i_m_b_fire,

    output logic o_active
);

  logic [COUNT_W-1:0] reads_r;
  logic [COUNT_W-1:0] writes_r;
  logic idle;

  // Count downstream transactions in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r <= '0;
      writes_r <= '0;
    end else begin
      if (i_m_ar_fire && !i_m_r_last_fire) begin
        reads_r <= reads_r + 1'b1;
      end else if (!i_m_ar_fire && i_m_r_last_fire) begin
        reads_r <= reads_r - 1'b1;
      end
      if (i_m_aw_fire && !i_m_b_fire) begin
        writes_r <= writes_r + 1'b1;
      end else if (!i_m_aw_fire && i_m_b_fire) begin
        writes_r <= writes_r - 1'b1;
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

  a_read_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_r_last_fire |-> reads_r != '0);
  a_write_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_b_fire |-> writes_r != '0);
  a_read_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reads_r == COUNT_W'(MAX_OUTSTANDING) |-> !i_m_ar_fire || i_m_r_last_fire);
  a_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writes_r == COUNT_W'(MAX_OUTSTANDING) |-> !i_m_aw_fire || i_m_b_fire);

endmodule
