// Initialization properties

module ume_init_props
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_cmd_valid,
    input logic o_cmd_ready,
    input major_t i_hwm,
    input logic o_hwm_valid,
    input major_t o_hwm_value,

    input logic o_aes_req_valid,
    input logic i_aes_req_ready,
    input aes_req_t o_aes_req
);

  logic active_r;
  major_t next_major_r;

  // Take the mark at the command, every line of the region gets the next major
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_cmd_valid && o_cmd_ready) begin
      active_r <= 1'b1;
      next_major_r <= i_hwm + 1'b1;
    end
  end

  // Data pads use the next major and minor zero
  a_pad_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aes_req_valid && i_aes_req_ready && !o_aes_req.key.tree && !o_aes_req.raw
      |-> active_r && o_aes_req.data[BLOCK_W-LINE_ADDR_W-1-:MAJOR_W+MINOR_W] == {next_major_r, minor_t'(0)})
  else $error("init props: pad request with a counter other than the next major");

  // The mark is raised to that major
  a_hwm_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hwm_valid |-> active_r && o_hwm_value == next_major_r)
  else $error("init props: high-water mark raised to another major");

endmodule

bind ume_init ume_init_props u_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cmd_valid    (i_cmd_valid),
    .o_cmd_ready    (o_cmd_ready),
    .i_hwm          (i_hwm),
    .o_hwm_valid    (o_hwm_valid),
    .o_hwm_value    (o_hwm_value),
    .o_aes_req_valid(o_aes_req_valid),
    .i_aes_req_ready(i_aes_req_ready),
    .o_aes_req      (o_aes_req)
);
