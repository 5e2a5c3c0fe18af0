// Counter cache execute stage

module ume_ctr_exec
  import ume_pkg::*;
#(
    parameter  int unsigned SETS  = CTR_SETS,
    parameter  int unsigned WAYS  = CTR_WAYS,
    localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Replay register and lookup hit
    input logic                 i_rp_go,
    input ctr_req_t             i_rp_req,
    input logic                 i_rp_err,
    input logic     [WAY_W-1:0] i_rp_way,
    input logic                 i_lk_hit,
    input ctr_req_t             i_lk_req,
    input logic     [SET_W-1:0] i_lk_set,
    input logic     [WAY_W-1:0] i_lk_way,

    // Data RAM and installer
    input  line_t                   i_ram_rdata,
    input  logic                    i_installed,
    output logic                    o_wr_pending,
    output logic  [SET_W+WAY_W-1:0] o_wr_addr,
    output line_t                   o_wr_data,

    // Busy records
    input logic i_rec_hit,
    input logic i_rec_turn,

    // Stage state
    output logic                      o_valid,
    output logic                      o_go,
    output logic                      o_inc,
    output logic                      o_overflow,
    output logic                      o_err,
    output page_idx_t                 o_page,
    output logic      [TRK_TAG_W-1:0] o_tag,
    output logic      [    SET_W-1:0] o_set,
    output logic      [    WAY_W-1:0] o_way,

    // Answers, re-encryption and high-water mark
    output logic       o_rsp_valid,
    input  logic       i_rsp_ready,
    output ctr_rsp_t   o_rsp,
    output logic       o_reenc_valid,
    input  logic       i_reenc_ready,
    output reenc_req_t o_reenc,
    output logic       o_hwm_valid,
    output major_t     o_hwm_major
);

  localparam minor_t MINOR_MAX = '1;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [SET_W+WAY_W-1:0] ram_addr_t;

  logic ex_valid_r;
  logic ex_go;
  logic wr_pending_r;
  ram_addr_t wr_addr_r;
  line_t wr_data_r;

  // Execute stage: key check, busy check, increment and answer
  ctr_req_t ex_req_r;
  logic ex_err_r;
  set_t ex_set_r;
  way_t ex_way_r;
  logic ex_cap_valid_r;
  ctr_block_t ex_cap_r;
  logic fwd_valid_r;
  ctr_block_t ex_block;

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
      ex_req_r <= i_rp_req;
      ex_err_r <= i_rp_err;
      ex_set_r <= i_rp_req.page[SET_W-1:0];
      ex_way_r <= i_rp_way;
    end else if (i_lk_hit) begin
      ex_req_r <= i_lk_req;
      ex_err_r <= 1'b0;
      ex_set_r <= i_lk_set;
      ex_way_r <= i_lk_way;
    end
  end

  // The block written by the last increment is newer than a read issued beside it
  always_comb begin
    if (ex_cap_valid_r) begin
      ex_block = ex_cap_r;
    end else if (fwd_valid_r && wr_addr_r == {ex_set_r, ex_way_r}) begin
      ex_block = ctr_block_t'(wr_data_r);
    end else begin
      ex_block = i_ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_cap_valid_r <= 1'b0;
    end else if (ex_go || !ex_valid_r) begin
      ex_cap_valid_r <= 1'b0;
    end else begin
      ex_cap_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_valid_r && !ex_cap_valid_r) begin
      ex_cap_r <= ex_block;
    end
  end

  // Decide the answer
  minor_t ex_minor_old;
  logic ex_key_ok;
  logic ex_busy;
  logic ex_inc;
  logic ex_overflow;
  logic ex_ovf_stall;
  ctr_status_e ex_status;
  ctr_block_t ex_block_new;
  logic ex_rsp_full;

  assign ex_minor_old = ex_block.minor[ex_req_r.line];
  assign ex_key_ok = (ex_block.key_id == ex_req_r.key_id);
  assign ex_busy = i_rec_hit && !i_rec_turn;
  assign ex_inc = !ex_err_r && !ex_busy && ex_key_ok && (ex_req_r.op == CTR_OP_INC);
  assign ex_overflow = ex_inc && (ex_minor_old == MINOR_MAX);
  assign ex_ovf_stall = ex_overflow && o_reenc_valid;
  assign ex_go = ex_valid_r && !ex_rsp_full && !ex_ovf_stall;

  always_comb begin
    if (ex_busy) begin
      ex_status = CTR_ST_BUSY;
    end else if (ex_err_r) begin
      ex_status = CTR_ST_ERROR;
    end else if (!ex_key_ok) begin
      ex_status = CTR_ST_KEY_MISMATCH;
    end else begin
      ex_status = CTR_ST_OK;
    end
  end

  always_comb begin
    ex_block_new = ex_block;
    if (ex_overflow) begin
      ex_block_new.major = ex_block.major + 1'b1;
      ex_block_new.minor = '0;
    end else begin
      ex_block_new.minor[ex_req_r.line] = ex_minor_old + 1'b1;
    end
  end

  // Answer queue of two
  ctr_rsp_t ex_rsp;

  always_comb begin
    ex_rsp.tag = ex_req_r.tag;
    ex_rsp.status = ex_status;
    ex_rsp.major = ex_overflow ? ex_block_new.major : ex_block.major;
    ex_rsp.major_old = ex_block.major;
    ex_rsp.minor_old = ex_minor_old;
    ex_rsp.minor_new = ex_inc ? ex_block_new.minor[ex_req_r.line] : ex_minor_old;
    ex_rsp.overflow = ex_overflow;
    if (ex_status != CTR_ST_OK) begin
      ex_rsp.major = '0;
      ex_rsp.major_old = '0;
      ex_rsp.minor_old = '0;
      ex_rsp.minor_new = '0;
    end
  end

  ume_meta_queue #(
      .WIDTH($bits(ctr_rsp_t))
  ) u_rspq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ex_go),
      .i_data (ex_rsp),
      .o_full (ex_rsp_full),
      .i_pop  (o_rsp_valid && i_rsp_ready),
      .o_valid(o_rsp_valid),
      .o_data (o_rsp)
  );

  // Write the incremented block back in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
      fwd_valid_r  <= 1'b0;
    end else begin
      wr_pending_r <= ex_go && ex_inc;
      if (ex_go && ex_inc) begin
        fwd_valid_r <= 1'b1;
      end else if (i_installed) begin
        fwd_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_go && ex_inc) begin
      wr_addr_r <= {ex_set_r, ex_way_r};
      wr_data_r <= ex_block_new;
    end
  end

  // Hand the old block to re-encryption
  logic reenc_valid_r;
  reenc_req_t reenc_r;
  logic hwm_valid_r;
  major_t hwm_major_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reenc_valid_r <= 1'b0;
      hwm_valid_r   <= 1'b0;
    end else begin
      if (reenc_valid_r && i_reenc_ready) begin
        reenc_valid_r <= 1'b0;
      end
      if (ex_go && ex_overflow) begin
        reenc_valid_r <= 1'b1;
      end
      hwm_valid_r <= ex_go && ex_overflow;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_go && ex_overflow) begin
      reenc_r.page <= ex_req_r.page;
      reenc_r.old_block <= ex_block;
      reenc_r.new_major <= ex_block_new.major;
      hwm_major_r <= ex_block_new.major;
    end
  end

  assign o_reenc_valid = reenc_valid_r;
  assign o_reenc = reenc_r;
  assign o_hwm_valid = hwm_valid_r;
  assign o_hwm_major = hwm_major_r;

  assign o_valid = ex_valid_r;
  assign o_go = ex_go;
  assign o_inc = ex_inc;
  assign o_overflow = ex_overflow;
  assign o_err = ex_err_r;
  assign o_page = ex_req_r.page;
  assign o_tag = ex_req_r.tag;
  assign o_set = ex_set_r;
  assign o_way = ex_way_r;
  assign o_wr_pending = wr_pending_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;

  // Handshakes
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ))
  else $error("ctr_exec: response changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reenc_valid && !i_reenc_ready |=> o_reenc_valid && $stable(
      o_reenc
  ))
  else $error("ctr_exec: re-encryption request changed while stalled");

endmodule
