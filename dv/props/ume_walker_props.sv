// Walker properties

module ume_walker_props
  import ume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_walk_req_valid,
    input logic o_walk_req_ready,
    input walk_req_t i_walk_req,
    input logic o_walk_rsp_valid,
    input logic i_walk_rsp_ready,
    input walk_rsp_t o_walk_rsp
);

  localparam int unsigned TAGS = 2 ** JOB_W;

  // Answer each accepted walk once, under its tag and operation
  logic [TAGS-1:0] any_open_r;
  walk_op_e open_op_r[TAGS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_open_r <= '0;
    end else begin
      if (o_walk_rsp_valid && i_walk_rsp_ready) begin
        any_open_r[o_walk_rsp.tag] <= 1'b0;
      end
      if (i_walk_req_valid && o_walk_req_ready) begin
        any_open_r[i_walk_req.tag] <= 1'b1;
        open_op_r[i_walk_req.tag]  <= i_walk_req.op;
      end
    end
  end

  a_walk_rsp_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_rsp_valid |-> any_open_r[o_walk_rsp.tag] && open_op_r[o_walk_rsp.tag] == o_walk_rsp.op)
  else $error("walker props: answer for a walk that is not open");

endmodule

bind ume_walker ume_walker_props u_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_walk_req_valid(i_walk_req_valid),
    .o_walk_req_ready(o_walk_req_ready),
    .i_walk_req      (i_walk_req),
    .o_walk_rsp_valid(o_walk_rsp_valid),
    .i_walk_rsp_ready(i_walk_rsp_ready),
    .o_walk_rsp      (o_walk_rsp)
);
