// Walker responses and error events

module ume_walk_report
  import ume_pkg::*;
  import ume_walk_pkg::*;
#(
    parameter  int unsigned SLOTS  = WALK_SLOTS,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input slot_t [SLOTS-1:0] i_slot,

    // Walk responses, lowest slot first
    output logic                   o_walk_rsp_valid,
    input  logic                   i_walk_rsp_ready,
    output walk_rsp_t              o_walk_rsp,
    output logic                   o_rsp_clear,
    output logic      [SLOT_W-1:0] o_rsp_slot,

    // Error events: commit engine, then slots, then write-backs
    input  logic                  i_commit_err_valid,
    input  err_evt_t              i_commit_err,
    input  logic                  i_wb_err_valid,
    input  err_evt_t              i_wb_err,
    output logic                  o_wb_err_ready,
    output logic                  o_err_clear,
    output logic     [SLOT_W-1:0] o_err_slot,
    output logic                  o_err_valid,
    output err_evt_t              o_err,

    output logic o_busy
);

  logic rsp_valid_r, rsp_valid_nxt;
  walk_rsp_t rsp_r, rsp_nxt;
  logic err_valid_r, err_valid_nxt;
  err_evt_t err_r, err_nxt;

  // Pick the next response once the last one is taken
  always_comb begin
    rsp_valid_nxt = rsp_valid_r;
    rsp_nxt = rsp_r;
    o_rsp_clear = 1'b0;
    o_rsp_slot = '0;
    if (!rsp_valid_r || i_walk_rsp_ready) begin
      rsp_valid_nxt = 1'b0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (i_slot[s].rsp_pending) begin
          o_rsp_clear = 1'b1;
          o_rsp_slot  = SLOT_W'(s);
        end
      end
      if (o_rsp_clear) begin
        rsp_valid_nxt = 1'b1;
        rsp_nxt = '{
            tag: i_slot[o_rsp_slot].tag,
            op: i_slot[o_rsp_slot].op,
            fail: i_slot[o_rsp_slot].fail,
            level: i_slot[o_rsp_slot].fail_level
        };
      end
    end
  end

  // Pick one error event a cycle
  always_comb begin
    err_valid_nxt = 1'b0;
    err_nxt = err_r;
    o_err_clear = 1'b0;
    o_err_slot = '0;
    o_wb_err_ready = 1'b0;
    if (i_commit_err_valid) begin
      err_valid_nxt = 1'b1;
      err_nxt = i_commit_err;
    end else begin
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (i_slot[s].err_pending) begin
          o_err_clear = 1'b1;
          o_err_slot  = SLOT_W'(s);
        end
      end
      if (o_err_clear) begin
        err_valid_nxt = 1'b1;
        err_nxt = '{
            cause: CAUSE_TREE_MAC,
            level: 3'd1,
            addr: {i_slot[o_err_slot].line_addr, {LINE_OFS_W{1'b0}}}
        };
      end else if (i_wb_err_valid) begin
        o_wb_err_ready = 1'b1;
        err_valid_nxt = 1'b1;
        err_nxt = i_wb_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      err_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= rsp_valid_nxt;
      err_valid_r <= err_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r <= rsp_nxt;
    err_r <= err_nxt;
  end

  assign o_walk_rsp_valid = rsp_valid_r;
  assign o_walk_rsp = rsp_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_busy = rsp_valid_r || err_valid_r;

  // A response holds until taken
  a_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_rsp_valid && !i_walk_rsp_ready |=> o_walk_rsp_valid && $stable(
      o_walk_rsp
  ));

endmodule
