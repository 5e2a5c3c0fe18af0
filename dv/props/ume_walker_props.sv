// Walker properties

module ume_walker_props
  import ume_pkg::*;
#(
    parameter int unsigned SLOTS = WALK_SLOTS,
    parameter int unsigned MSHRS = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_locked,

    input logic i_walk_req_valid,
    input logic o_walk_req_ready,
    input walk_req_t i_walk_req,
    input logic o_walk_rsp_valid,
    input logic i_walk_rsp_ready,
    input walk_rsp_t o_walk_rsp,

    input logic o_dn_req_valid,
    input logic i_dn_req_ready,
    input dn_req_t o_dn_req,
    input logic i_dn_rsp_valid,
    input dn_rsp_t i_dn_rsp,

    input logic o_aes_req_valid,
    input logic i_aes_req_ready,
    input aes_req_t o_aes_req,
    input logic [AES_LANES-1:0] i_aes_rsp_valid,
    input logic [AES_LANES-1:0] o_aes_rsp_ready,
    input aes_rsp_t [AES_LANES-1:0] i_aes_rsp,

    input logic o_gh_req_valid,
    input logic i_gh_req_ready,
    input gh_req_t o_gh_req,
    input logic i_gh_rsp_valid,
    input logic o_gh_rsp_ready,
    input gh_rsp_t i_gh_rsp
);

  localparam int unsigned TAGS = 2 ** JOB_W;
  localparam longint unsigned PICK = 2 * (SLOTS + MSHRS) + 4;

  longint unsigned now;
  longint unsigned dn_start;
  longint unsigned aes_start;
  longint unsigned gh_start;
  longint unsigned dn_sent[TAGS];
  longint unsigned aes_sent[TAGS];
  longint unsigned gh_sent[TAGS];
  longint unsigned node_read_max;
  longint unsigned node_read_bound;
  longint unsigned aes_max;
  longint unsigned gh_max;
  longint unsigned walk_start[TAGS];
  logic [TAGS-1:0] walk_open;
  logic [TAGS-1:0] read_open;
  logic dn_wait;
  logic aes_wait;
  logic gh_wait;

  // Walk length bound stated in the walker, with the node read and tree MAC
  // times measured in this run, doubled for one hazard wait
  function automatic longint unsigned bound();
    longint unsigned one;
    one = 5 * (PICK + 5) + (DN_RETRIES + 1) * node_read_bound + aes_max + gh_max + 8 * MSHRS +
        5 * (SLOTS - 1) + 12;
    return 2 * one;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now <= 0;
      dn_wait <= 1'b0;
      aes_wait <= 1'b0;
      gh_wait <= 1'b0;
      node_read_max <= 0;
      read_open <= '0;
      aes_max <= 0;
      gh_max <= 0;
      walk_open <= '0;
    end else begin
      now <= now + 1;

      // Time each request from its first valid cycle
      dn_wait <= o_dn_req_valid && !i_dn_req_ready;
      aes_wait <= o_aes_req_valid && !i_aes_req_ready;
      gh_wait <= o_gh_req_valid && !i_gh_req_ready;
      if (o_dn_req_valid && !dn_wait) dn_start <= now;
      if (o_aes_req_valid && !aes_wait) aes_start <= now;
      if (o_gh_req_valid && !gh_wait) gh_start <= now;
      if (o_dn_req_valid && i_dn_req_ready) begin
        dn_sent[o_dn_req.tag] <= dn_wait ? dn_start : now;
      end
      if (o_aes_req_valid && i_aes_req_ready) begin
        aes_sent[o_aes_req.job] <= aes_wait ? aes_start : now;
      end
      if (o_gh_req_valid && i_gh_req_ready) begin
        gh_sent[o_gh_req.job] <= gh_wait ? gh_start : now;
      end

      // Track node reads in flight
      if (i_dn_rsp_valid && !i_dn_rsp.write && i_dn_rsp.beat) begin
        read_open[i_dn_rsp.tag] <= 1'b0;
      end
      if (o_dn_req_valid && i_dn_req_ready && o_dn_req.cls == DN_META_RD) begin
        read_open[o_dn_req.tag] <= 1'b1;
      end

      // Keep the longest node read and tree MAC parts
      if (i_dn_rsp_valid && !i_dn_rsp.write && i_dn_rsp.beat &&
          now - dn_sent[i_dn_rsp.tag] > node_read_max) begin
        node_read_max <= now - dn_sent[i_dn_rsp.tag];
      end
      for (int l = 0; l < AES_LANES; l++) begin
        if (i_aes_rsp_valid[l] && o_aes_rsp_ready[l] && now - aes_sent[i_aes_rsp[l].job] > aes_max) begin
          aes_max <= now - aes_sent[i_aes_rsp[l].job];
        end
      end
      if (i_gh_rsp_valid && o_gh_rsp_ready && now - gh_sent[i_gh_rsp.job] > gh_max) begin
        gh_max <= now - gh_sent[i_gh_rsp.job];
      end

      // Open verify walks until answered, and stop timing once locked
      if (o_walk_rsp_valid && i_walk_rsp_ready) begin
        walk_open[o_walk_rsp.tag] <= 1'b0;
      end
      if (i_walk_req_valid && o_walk_req_ready && i_walk_req.op == WALK_VERIFY) begin
        walk_open[i_walk_req.tag] <= 1'b1;
        walk_start[i_walk_req.tag] <= now;
      end
      if (i_locked) begin
        walk_open <= '0;
      end
    end
  end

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
        open_op_r[i_walk_req.tag] <= i_walk_req.op;
      end
    end
  end

  a_walk_rsp_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_rsp_valid |-> any_open_r[o_walk_rsp.tag] && open_op_r[o_walk_rsp.tag] == o_walk_rsp.op)
  else $error("walker props: answer for a walk that is not open");

  // Count node reads still in flight in R, because a walk can stay open on
  // the longest read of the run before that read has answered
  always_comb begin
    node_read_bound = node_read_max;
    if (dn_wait && o_dn_req_valid && o_dn_req.cls == DN_META_RD &&
        now - dn_start > node_read_bound) begin
      node_read_bound = now - dn_start;
    end
    for (int t = 0; t < TAGS; t++) begin
      if (read_open[t] && now - dn_sent[t] > node_read_bound) begin
        node_read_bound = now - dn_sent[t];
      end
    end
  end

  // Every verify walk answers within the stated bound
  logic walk_late;

  always_comb begin
    walk_late = 1'b0;
    for (int t = 0; t < TAGS; t++) begin
      if (walk_open[t] && now - walk_start[t] > bound()) begin
        walk_late = 1'b1;
      end
    end
  end

  a_walk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_late)
  else $error("walker props: verify walk open past the stated bound");

endmodule

bind ume_walker ume_walker_props #(
    .SLOTS(SLOTS),
    .MSHRS(MSHRS)
) u_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_locked        (i_locked),
    .i_walk_req_valid(i_walk_req_valid),
    .o_walk_req_ready(o_walk_req_ready),
    .i_walk_req      (i_walk_req),
    .o_walk_rsp_valid(o_walk_rsp_valid),
    .i_walk_rsp_ready(i_walk_rsp_ready),
    .o_walk_rsp      (o_walk_rsp),
    .o_dn_req_valid  (o_dn_req_valid),
    .i_dn_req_ready  (i_dn_req_ready),
    .o_dn_req        (o_dn_req),
    .i_dn_rsp_valid  (i_dn_rsp_valid),
    .i_dn_rsp        (i_dn_rsp),
    .o_aes_req_valid (o_aes_req_valid),
    .i_aes_req_ready (i_aes_req_ready),
    .o_aes_req       (o_aes_req),
    .i_aes_rsp_valid (i_aes_rsp_valid),
    .o_aes_rsp_ready (o_aes_rsp_ready),
    .i_aes_rsp       (i_aes_rsp),
    .o_gh_req_valid  (o_gh_req_valid),
    .i_gh_req_ready  (i_gh_req_ready),
    .o_gh_req        (o_gh_req),
    .i_gh_rsp_valid  (i_gh_rsp_valid),
    .o_gh_rsp_ready  (o_gh_rsp_ready),
    .i_gh_rsp        (i_gh_rsp)
);
