// MAC cache execute stage

module ume_mac_exec
  import ume_pkg::*;
#(
    parameter  int unsigned SETS   = MAC_SETS,
    parameter  int unsigned WAYS   = MAC_WAYS,
    localparam int unsigned SET_W  = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned WORD_W = $clog2(TREE_ARITY)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Replay register and lookup hit
    input logic                 i_rp_go,
    input logic                 i_rp_re,
    input mac_req_t             i_rp_req,
    input logic                 i_rp_err,
    input logic     [SET_W-1:0] i_rp_set,
    input logic     [WAY_W-1:0] i_rp_way,
    input logic                 i_lk_hit,
    input logic                 i_lk_re,
    input mac_req_t             i_lk_req,
    input logic     [SET_W-1:0] i_lk_set,
    input logic     [WAY_W-1:0] i_lk_way,

    // Data RAM and installer
    input  line_t                   i_ram_rdata,
    input  logic                    i_installed,
    output logic                    o_wr_pending,
    output logic  [SET_W+WAY_W-1:0] o_wr_addr,
    output line_t                   o_wr_data,

    // Stage state
    output logic              o_valid,
    output logic              o_go,
    output logic              o_write,
    output logic              o_err,
    output logic [ SET_W-1:0] o_set,
    output logic [ WAY_W-1:0] o_way,
    output logic [WORD_W-1:0] o_word,

    // Answers to the tracker and to re-encryption
    output logic     o_trk_rsp_valid,
    input  logic     i_trk_rsp_ready,
    output mac_rsp_t o_trk_rsp,
    output logic     o_re_rsp_valid,
    input  logic     i_re_rsp_ready,
    output mac_rsp_t o_re_rsp
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;

  typedef struct packed {
    logic re;
    mac_req_t req;
  } entry_t;

  logic ex_valid_r;
  logic ex_go;
  logic wr_pending_r;
  logic [SET_W+WAY_W-1:0] wr_addr_r;
  line_t wr_data_r;

  // Execute stage
  entry_t rp_entry;
  entry_t lk_entry;

  assign rp_entry = '{re: i_rp_re, req: i_rp_req};
  assign lk_entry = '{re: i_lk_re, req: i_lk_req};

  entry_t ex_entry_r;
  logic ex_err_r;
  set_t ex_set_r;
  way_t ex_way_r;
  logic ex_cap_valid_r;
  line_t ex_cap_r;
  logic fwd_valid_r;
  line_t ex_line;
  line_t ex_line_new;
  logic [WORD_W-1:0] ex_word;
  logic ex_write;
  mac_rsp_t ex_rsp;
  logic ex_rsp_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_valid_r <= 1'b0;
    end else if (i_rp_go || i_lk_hit) begin
      ex_valid_r <= 1'b1;
    end else if (ex_go) begin
      ex_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rp_go) begin
      ex_entry_r <= rp_entry;
      ex_err_r   <= i_rp_err;
      ex_set_r   <= i_rp_set;
      ex_way_r   <= i_rp_way;
    end else if (i_lk_hit) begin
      ex_entry_r <= lk_entry;
      ex_err_r   <= 1'b0;
      ex_set_r   <= i_lk_set;
      ex_way_r   <= i_lk_way;
    end
  end

  // The line written by the last write is newer than a read issued beside it
  always_comb begin
    if (ex_cap_valid_r) begin
      ex_line = ex_cap_r;
    end else if (fwd_valid_r && wr_addr_r == {ex_set_r, ex_way_r}) begin
      ex_line = wr_data_r;
    end else begin
      ex_line = i_ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_cap_valid_r <= 1'b0;
    end else begin
      ex_cap_valid_r <= ex_valid_r && !ex_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_valid_r && !ex_cap_valid_r) begin
      ex_cap_r <= ex_line;
    end
  end

  assign ex_word  = ex_entry_r.req.line[WORD_W-1:0];
  assign ex_write = !ex_err_r && ex_entry_r.req.write;

  always_comb begin
    ex_line_new = ex_line;
    ex_line_new[ex_word*MAC_W+:MAC_W] = mac_to_lanes(ex_entry_r.req.mac);
    ex_rsp.src = ex_entry_r.req.src;
    ex_rsp.tag = ex_entry_r.req.tag;
    ex_rsp.error = ex_err_r;
    ex_rsp.mac = (ex_err_r || ex_entry_r.req.write) ? '0 :
        lanes_to_mac(ex_line[ex_word*MAC_W+:MAC_W]);
  end

  // Answer queues, one per port
  logic [1:0] rspq_full;

  assign ex_rsp_full = rspq_full[ex_entry_r.re];
  assign ex_go = ex_valid_r && !ex_rsp_full;

  ume_meta_queue #(
      .WIDTH($bits(mac_rsp_t))
  ) u_trk_rspq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ex_go && !ex_entry_r.re),
      .i_data (ex_rsp),
      .o_full (rspq_full[0]),
      .i_pop  (o_trk_rsp_valid && i_trk_rsp_ready),
      .o_valid(o_trk_rsp_valid),
      .o_data (o_trk_rsp)
  );

  ume_meta_queue #(
      .WIDTH($bits(mac_rsp_t))
  ) u_re_rspq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ex_go && ex_entry_r.re),
      .i_data (ex_rsp),
      .o_full (rspq_full[1]),
      .i_pop  (o_re_rsp_valid && i_re_rsp_ready),
      .o_valid(o_re_rsp_valid),
      .o_data (o_re_rsp)
  );

  // Write the updated line back in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
      fwd_valid_r  <= 1'b0;
    end else begin
      wr_pending_r <= ex_go && ex_write;
      if (ex_go && ex_write) begin
        fwd_valid_r <= 1'b1;
      end else if (i_installed) begin
        fwd_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_go && ex_write) begin
      wr_addr_r <= {ex_set_r, ex_way_r};
      wr_data_r <= ex_line_new;
    end
  end


  assign o_valid = ex_valid_r;
  assign o_go = ex_go;
  assign o_write = ex_write;
  assign o_err = ex_err_r;
  assign o_set = ex_set_r;
  assign o_way = ex_way_r;
  assign o_word = ex_word;
  assign o_wr_pending = wr_pending_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;

  // Handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trk_rsp_valid && !i_trk_rsp_ready |=> o_trk_rsp_valid && $stable(
      o_trk_rsp
  ))
  else $error("mac_exec: tracker answer changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_re_rsp_valid && !i_re_rsp_ready |=> o_re_rsp_valid && $stable(
      o_re_rsp
  ))
  else $error("mac_exec: re-encryption answer changed while stalled");

endmodule
