// Upstream read beats and write responses

module ume_front_rsp
  import ume_pkg::*;
  import ume_front_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = RD_ENTRIES,
    parameter int unsigned WRITE_ENTRIES = WR_ENTRIES,
    localparam int unsigned RD_IDX_W = $clog2(READ_ENTRIES),
    localparam int unsigned WR_IDX_W = $clog2(WRITE_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lines handed to the tracker
    input logic                i_rd_alloc,
    input logic [RD_IDX_W-1:0] i_rd_alloc_idx,
    input rd_desc_t            i_rd_desc,
    input logic                i_wr_alloc,
    input logic [WR_IDX_W-1:0] i_wr_alloc_idx,
    input wr_desc_t            i_wr_desc,

    // Line completions from the tracker
    input  logic                i_rd_rsp_valid,
    output logic                o_rd_rsp_ready,
    input  logic [RD_IDX_W-1:0] i_rd_rsp_idx,
    input  line_t               i_rd_rsp_data,
    input  axi_resp_e           i_rd_rsp_resp,
    input  logic                i_wr_rsp_valid,
    output logic                o_wr_rsp_ready,
    input  logic [WR_IDX_W-1:0] i_wr_rsp_idx,
    input  axi_resp_e           i_wr_rsp_resp,

    // Read data
    output logic              o_s_rvalid,
    input  logic              i_s_rready,
    output logic [  ID_W-1:0] o_s_rid,
    output logic [DATA_W-1:0] o_s_rdata,
    output logic [       1:0] o_s_rresp,
    output logic              o_s_rlast,

    // Write response
    output logic            o_s_bvalid,
    input  logic            i_s_bready,
    output logic [ID_W-1:0] o_s_bid,
    output logic [     1:0] o_s_bresp,

    output logic o_busy
);

  localparam int unsigned IDS = 1 << ID_W;

  rd_desc_t rd_desc_r[READ_ENTRIES];
  logic [READ_ENTRIES-1:0] rd_desc_valid_r;
  logic rd_desc_pop;
  wr_desc_t wr_desc_r[WRITE_ENTRIES];
  wr_desc_t wr_desc_head;
  logic [WRITE_ENTRIES-1:0] wr_desc_valid_r;
  logic wr_desc_pop;

  // Beat layout of each line in the tracker, by entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_desc_valid_r <= '0;
    end else begin
      if (i_rd_alloc) begin
        rd_desc_valid_r[i_rd_alloc_idx] <= 1'b1;
      end
      if (rd_desc_pop) begin
        rd_desc_valid_r[i_rd_rsp_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_alloc) begin
      rd_desc_r[i_rd_alloc_idx] <= i_rd_desc;
    end
  end

  // Burst of each line in the tracker, by entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_desc_valid_r <= '0;
    end else begin
      if (i_wr_alloc) begin
        wr_desc_valid_r[i_wr_alloc_idx] <= 1'b1;
      end
      if (wr_desc_pop) begin
        wr_desc_valid_r[i_wr_rsp_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_alloc) begin
      wr_desc_r[i_wr_alloc_idx] <= i_wr_desc;
    end
  end

  assign wr_desc_head = wr_desc_r[i_wr_rsp_idx];

  // -------------------------------------------------------------------------
  // Read data beats
  // -------------------------------------------------------------------------

  logic rl_valid_r;
  line_t rl_data_r;
  axi_resp_e rl_resp_r;
  rd_desc_t rl_desc_r;
  logic r_fire;
  logic rl_done;

  assign r_fire = rl_valid_r && i_s_rready;
  assign rl_done = r_fire && (rl_desc_r.beats == BEATS_W'(1));
  assign o_rd_rsp_ready = !rl_valid_r || rl_done;
  assign rd_desc_pop = i_rd_rsp_valid && o_rd_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rl_valid_r <= 1'b0;
    end else if (rd_desc_pop) begin
      rl_valid_r <= 1'b1;
    end else if (rl_done) begin
      rl_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_desc_pop) begin
      rl_data_r <= i_rd_rsp_data;
      rl_resp_r <= i_rd_rsp_resp;
      rl_desc_r <= rd_desc_r[i_rd_rsp_idx];
    end else if (r_fire) begin
      rl_desc_r.beats  <= rl_desc_r.beats - 1'b1;
      rl_desc_r.offset <= step_offset(rl_desc_r.offset, rl_desc_r.size, rl_desc_r.wrap_mask);
    end
  end

  assign o_s_rvalid = rl_valid_r;
  assign o_s_rid = rl_desc_r.id;
  assign o_s_rdata = rl_desc_r.offset[LINE_OFS_W-1] ? rl_data_r[LINE_BITS-1:DATA_W] :
      rl_data_r[DATA_W-1:0];
  assign o_s_rresp = rl_resp_r;
  assign o_s_rlast = rl_desc_r.last && (rl_desc_r.beats == BEATS_W'(1));

  // -------------------------------------------------------------------------
  // Write responses, one per burst
  // -------------------------------------------------------------------------

  logic b_valid_r;
  logic [ID_W-1:0] b_id_r;
  logic b_error_r;
  logic [IDS-1:0] burst_error_r;
  logic line_error;

  // Lines of one burst answer in order, but lines of other IDs may come
  // between them, so failures are gathered per ID
  assign line_error = (i_wr_rsp_resp != RESP_OKAY);
  assign o_wr_rsp_ready = !wr_desc_head.last || !b_valid_r || i_s_bready;
  assign wr_desc_pop = i_wr_rsp_valid && o_wr_rsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      burst_error_r <= '0;
    end else begin
      if (wr_desc_pop && wr_desc_head.last) begin
        b_valid_r <= 1'b1;
      end else if (i_s_bready) begin
        b_valid_r <= 1'b0;
      end
      if (wr_desc_pop) begin
        burst_error_r[wr_desc_head.id] <= !wr_desc_head.last &&
            (burst_error_r[wr_desc_head.id] || line_error);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_desc_pop && wr_desc_head.last) begin
      b_id_r <= wr_desc_head.id;
      b_error_r <= burst_error_r[wr_desc_head.id] || line_error;
    end
  end

  assign o_s_bvalid = b_valid_r;
  assign o_s_bid = b_id_r;
  assign o_s_bresp = b_error_r ? RESP_SLVERR : RESP_OKAY;

  assign o_busy = (rd_desc_valid_r != '0) || (wr_desc_valid_r != '0) || rl_valid_r || b_valid_r;

`ifndef SYNTHESIS
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast}
  ));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      {o_s_bid, o_s_bresp}
  ));
  a_rd_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_rsp_valid |-> rd_desc_valid_r[i_rd_rsp_idx]);
  a_wr_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_rsp_valid |-> wr_desc_valid_r[i_wr_rsp_idx]);
`endif

endmodule
