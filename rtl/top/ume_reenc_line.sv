// Overflowing line for re-encryption

module ume_reenc_line
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Counter requests and responses seen on the tracker channel
    input logic                      i_ctr_req_fire,
    input logic [     TRK_TAG_W-1:0] i_ctr_req_tag,
    input logic [LINE_IN_PAGE_W-1:0] i_ctr_req_line,
    input logic                      i_ctr_rsp_fire,
    input logic [     TRK_TAG_W-1:0] i_ctr_rsp_tag,
    input logic                      i_ctr_rsp_overflow,

    // Hand-over from the counter cache to the engine
    input  logic                      i_valid,
    output logic                      o_ready,
    output logic                      o_valid,
    input  logic                      i_ready,
    output logic [LINE_IN_PAGE_W-1:0] o_line
);

  localparam int unsigned TAGS = 2 ** TRK_TAG_W;

  logic [TAGS-1:0][LINE_IN_PAGE_W-1:0] line_r;
  logic known_r;

  // Remember the line of every counter request by its tag
  always_ff @(posedge i_clk) begin
    if (i_ctr_req_fire) begin
      line_r[i_ctr_req_tag] <= i_ctr_req_line;
    end
  end

  // Take the line from the response that reports the overflow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= 1'b0;
    end else if (o_valid && i_ready) begin
      known_r <= 1'b0;
    end else if (i_ctr_rsp_fire && i_ctr_rsp_overflow) begin
      known_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctr_rsp_fire && i_ctr_rsp_overflow) begin
      o_line <= line_r[i_ctr_rsp_tag];
    end
  end

  assign o_valid = i_valid && known_r;
  assign o_ready = i_ready && known_r;

  a_one_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      known_r && !(o_valid && i_ready) |-> !(i_ctr_rsp_fire && i_ctr_rsp_overflow));

endmodule
